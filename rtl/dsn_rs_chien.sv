// Chien search and Forney values for one codeword, five positions a cycle over 51 cycles.
// Symbol n is a root when the locator vanishes at alpha^(n+1). Its error value is the
// evaluator over the odd part of the locator at that point, with the evaluator terms
// carrying an extra alpha^16 per step. The codeword is uncorrectable unless the number of
// roots equals the locator length.
module dsn_rs_chien (
    input  logic                                                clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                start_i,
    input  dsn_rs_pkg::symbol_t [           dsn_rs_pkg::RS_T:0] locator_i,
    input  dsn_rs_pkg::symbol_t [         dsn_rs_pkg::RS_T-1:0] evaluator_i,
    input  logic                [dsn_rs_pkg::ERROR_COUNT_W-1:0] length_i,
    input  logic                                                length_fail_i,
    output logic                                                done_o,
    output logic                                                uncorrectable_o,
    output logic                [dsn_rs_pkg::ERROR_COUNT_W-1:0] error_count_o,
    output dsn_rs_pkg::symbol_t [         dsn_rs_pkg::RS_T-1:0] position_o,
    output dsn_rs_pkg::symbol_t [         dsn_rs_pkg::RS_T-1:0] value_o
);

  import dsn_rs_pkg::*;
  import dsn_rs_tables_pkg::*;

  localparam int unsigned STEP_W = $clog2(CHIEN_STEPS);
  localparam int unsigned ROOT_COUNT_W = $clog2(RS_N + 1);
  localparam int unsigned EVALUATOR_SHIFT = RS_PARITY;

  typedef logic [CHIEN_POSITIONS-1:0][SYMBOL_W-1:0] lane_symbols_t;

  // Step counter
  logic              busy;
  logic [STEP_W-1:0] step;
  logic              last_step;

  assign last_step = busy && (step == STEP_W'(CHIEN_STEPS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
    end else if (start_i) begin
      busy <= 1'b1;
      step <= '0;
    end else if (busy) begin
      busy <= !last_step;
      step <= step + 1'b1;
    end
  end

  // Term registers, positions 5c+1 .. 5c+5 in step c
  symbol_t [           RS_T:0] locator_term;
  symbol_t [         RS_T-1:0] evaluator_term;
  logic    [ERROR_COUNT_W-1:0] length_q;
  logic                        length_fail_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned i = 0; i <= RS_T; i++) begin
        locator_term[i] <= gf_mul(locator_i[i], alpha_pow(i));
      end
      for (int unsigned i = 0; i < RS_T; i++) begin
        evaluator_term[i] <= gf_mul(evaluator_i[i], alpha_pow(i + EVALUATOR_SHIFT));
      end
      length_q      <= length_i;
      length_fail_q <= length_fail_i;
    end else if (busy) begin
      for (int unsigned i = 0; i <= RS_T; i++) begin
        locator_term[i] <= gf_mul(locator_term[i], alpha_pow(CHIEN_POSITIONS * i));
      end
      for (int unsigned i = 0; i < RS_T; i++) begin
        evaluator_term[i] <=
            gf_mul(evaluator_term[i], alpha_pow(CHIEN_POSITIONS * (i + EVALUATOR_SHIFT)));
      end
    end
  end

  // Stage 1, polynomial sums
  logic          sum_valid;
  logic          sum_last;
  lane_symbols_t sum_total;
  lane_symbols_t sum_odd;
  lane_symbols_t sum_evaluator;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_last  <= 1'b0;
    end else begin
      sum_valid <= busy;
      sum_last  <= last_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < CHIEN_POSITIONS; p++) begin
      symbol_t total;
      symbol_t odd;
      symbol_t evaluator;
      total = '0;
      odd = '0;
      evaluator = '0;
      for (int unsigned i = 0; i <= RS_T; i++) begin
        symbol_t term;
        term = gf_mul(locator_term[i], alpha_pow(i * p));
        total ^= term;
        if (i % 2 == 1) odd ^= term;
      end
      for (int unsigned i = 0; i < RS_T; i++) begin
        evaluator ^= gf_mul(evaluator_term[i], alpha_pow((i + EVALUATOR_SHIFT) * p));
      end
      sum_total[p]     <= total;
      sum_odd[p]       <= odd;
      sum_evaluator[p] <= evaluator;
    end
  end

  // Stage 2, root test and inverse
  logic                                root_valid;
  logic                                root_last;
  logic          [CHIEN_POSITIONS-1:0] root;
  lane_symbols_t                       root_inverse;
  lane_symbols_t                       root_evaluator;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid <= 1'b0;
      root_last  <= 1'b0;
      root       <= '0;
    end else begin
      root_valid <= sum_valid;
      root_last  <= sum_last;
      for (int unsigned p = 0; p < CHIEN_POSITIONS; p++) begin
        root[p] <= sum_valid && (sum_total[p] == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < CHIEN_POSITIONS; p++) begin
      root_inverse[p]   <= RS_INV[sum_odd[p]];
      root_evaluator[p] <= sum_evaluator[p];
    end
  end

  // Stage 3, error values into the result list
  logic    [ROOT_COUNT_W-1:0] found;
  symbol_t                    position_base;
  logic                       finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found  <= '0;
      finish <= 1'b0;
    end else begin
      finish <= root_valid && root_last;
      if (start_i) begin
        found <= '0;
      end else if (root_valid) begin
        logic [ROOT_COUNT_W-1:0] count;
        count = found;
        for (int unsigned p = 0; p < CHIEN_POSITIONS; p++) begin
          count += ROOT_COUNT_W'(root[p]);
        end
        found <= count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      position_base <= '0;
    end else if (root_valid) begin
      logic [ROOT_COUNT_W-1:0] slot;
      slot = found;
      for (int unsigned p = 0; p < CHIEN_POSITIONS; p++) begin
        if (root[p] && slot < ROOT_COUNT_W'(RS_T)) begin
          position_o[slot[ERROR_COUNT_W-2:0]] <= position_base + SYMBOL_W'(p);
          value_o[slot[ERROR_COUNT_W-2:0]]    <= gf_mul(root_evaluator[p], root_inverse[p]);
        end
        slot += ROOT_COUNT_W'(root[p]);
      end
      position_base <= position_base + SYMBOL_W'(CHIEN_POSITIONS);
    end
  end

  // Verdict
  logic verdict_fail;

  assign verdict_fail = length_fail_q || (found != ROOT_COUNT_W'(length_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o          <= 1'b0;
      uncorrectable_o <= 1'b0;
      error_count_o   <= '0;
    end else begin
      done_o <= finish;
      if (finish) begin
        uncorrectable_o <= verdict_fail;
        error_count_o   <= verdict_fail ? '0 : length_q;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_i |-> !busy && !sum_valid && !root_valid && !finish);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_o && !uncorrectable_o |-> error_count_o <= ERROR_COUNT_W'(RS_T));

`endif

endmodule
