// Reformulated inversionless Berlekamp-Massey for one codeword, one iteration a cycle.
// The 25 processing elements hold the discrepancy polynomial and its shadow. After 16
// iterations elements 8..16 hold the error locator and elements 0..7 the evaluator in the
// form that the Chien stage expects. The locator length follows from the k counter.
module dsn_rs_bm (
    input  logic                                                clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                start_i,
    input  dsn_rs_pkg::symbol_t [    dsn_rs_pkg::RS_PARITY-1:0] syndrome_i,
    output logic                                                done_o,
    output dsn_rs_pkg::symbol_t [           dsn_rs_pkg::RS_T:0] locator_o,
    output dsn_rs_pkg::symbol_t [         dsn_rs_pkg::RS_T-1:0] evaluator_o,
    output logic                [dsn_rs_pkg::ERROR_COUNT_W-1:0] length_o,
    output logic                                                length_fail_o
);

  import dsn_rs_pkg::*;

  localparam int unsigned ELEMENTS = 3 * RS_T + 1;
  localparam int unsigned ITERATION_W = $clog2(RS_PARITY + 1);
  // k runs from -(2t + 1) to 2t
  localparam int unsigned K_W = $clog2(RS_PARITY + 1) + 1;

  logic                          busy;
  logic        [ITERATION_W-1:0] iteration;
  symbol_t     [   ELEMENTS-1:0] delta;
  symbol_t     [   ELEMENTS-1:0] theta;
  symbol_t                       gamma;
  logic signed [        K_W-1:0] k;
  logic                          last_iteration;
  logic                          swap;

  assign last_iteration = busy && (iteration == ITERATION_W'(RS_PARITY - 1));
  assign swap = (delta[0] != '0) && !k[K_W-1];

  // Iteration control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      iteration <= '0;
      done_o    <= 1'b0;
    end else begin
      done_o <= last_iteration;
      if (start_i) begin
        busy      <= 1'b1;
        iteration <= '0;
      end else if (busy) begin
        busy      <= !last_iteration;
        iteration <= iteration + 1'b1;
      end
    end
  end

  // Processing elements
  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned i = 0; i < ELEMENTS; i++) begin
        delta[i] <= (i < RS_PARITY) ? syndrome_i[i] : ((i == ELEMENTS - 1) ? 8'h01 : 8'h00);
        theta[i] <= (i < RS_PARITY) ? syndrome_i[i] : ((i == ELEMENTS - 1) ? 8'h01 : 8'h00);
      end
      gamma <= 8'h01;
      k     <= '0;
    end else if (busy) begin
      for (int unsigned i = 0; i < ELEMENTS; i++) begin
        symbol_t upper;
        upper = (i < ELEMENTS - 1) ? delta[i+1] : '0;
        delta[i] <= gf_mul(gamma, upper) ^ gf_mul(delta[0], theta[i]);
        if (swap) theta[i] <= upper;
      end
      if (swap) begin
        gamma <= delta[0];
        k     <= -k - K_W'(1);
      end else begin
        k <= k + K_W'(1);
      end
    end
  end

  // Results, L = (2t - k) / 2
  logic [K_W-1:0] length_twice;

  assign length_twice  = K_W'(RS_PARITY) - unsigned'(k);

  assign locator_o     = delta[2*RS_T:RS_T];
  assign evaluator_o   = delta[RS_T-1:0];
  assign length_o      = ERROR_COUNT_W'(length_twice[K_W-1:1]);
  assign length_fail_o = k[K_W-1];

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !busy);

  a_even_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_o && !length_fail_o |-> !length_twice[0]);

`endif

endmodule
