// Flip input of the window. Two producers offer groups of 48 flips, taken in turn when both
// are waiting. A taken group is split by macro in four lanes of 12 flips, and each cycle
// every macro queue takes the lowest pending flip aimed at it from each lane, as far as it
// has room. A second group waits in the input register meanwhile.
module dsn_window_flip_in
  import dsn_fec_pkg::*;
#(
    parameter type flip_t = dsn_fec_pkg::flip_t,
    parameter int unsigned MACROS = 2 * WIN_BANKS,
    parameter int unsigned LANES = 4
) (
    input  logic                                                              clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  flip_t [FLIP_GROUP-1:0]                                            sc_flip_i,
    input  logic                                                              sc_valid_i,
    output logic                                                              sc_ready_o,
    input  flip_t [FLIP_GROUP-1:0]                                            rs_flip_i,
    input  logic                                                              rs_valid_i,
    output logic                                                              rs_ready_o,
    output logic  [    MACROS-1:0][          LANES-1:0]                       push_o,
    output logic  [    MACROS-1:0][          LANES-1:0][$clog2(WIN_ROWS)-1:0] push_row_o,
    output logic  [    MACROS-1:0][          LANES-1:0][      WORD_BIT_W-2:0] push_bit_o,
    input  logic  [    MACROS-1:0][$clog2(LANES+1)-1:0]                       space_i,
    output logic                                                              idle_o
);

  localparam int unsigned ROW_W = $clog2(WIN_ROWS);
  localparam int unsigned HALF_BIT_W = WORD_BIT_W - 1;
  localparam int unsigned BANK_W = $clog2(WIN_BANKS);
  localparam int unsigned PRODUCT_W = 24;
  // Row = addr div 10 by multiplying with 3,277 / 32,768, exact for addresses below 2,560
  localparam logic [PRODUCT_W-1:0] ROW_FACTOR = PRODUCT_W'(3277);
  localparam int unsigned ROW_SHIFT = 15;
  localparam int unsigned LANE_FLIPS = FLIP_GROUP / LANES;
  localparam int unsigned SPACE_W = $clog2(LANES + 1);

  // Arbitration
  logic  [FLIP_GROUP-1:0] input_valid;
  flip_t [FLIP_GROUP-1:0] input_flip;
  logic                   prefer_rs;
  logic                   grant_rs;
  logic                   pass_on;
  logic                   split_free;

  logic                   running;
  logic                   input_full;
  logic                   accept;

  assign accept = (sc_valid_i && sc_ready_o) || (rs_valid_i && rs_ready_o);

  assign grant_rs = rs_valid_i && (!sc_valid_i || prefer_rs);
  // Ready comes straight from flops, so a group is taken only into an empty input register
  assign sc_ready_o = running && !input_full && !grant_rs;
  assign rs_ready_o = running && !input_full && grant_rs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_rs   <= 1'b0;
      input_valid <= '0;
      input_full  <= 1'b0;
    end else begin
      if (sc_valid_i && rs_valid_i && accept) begin
        prefer_rs <= !grant_rs;
      end
      if (accept) begin
        input_full <= 1'b1;
        for (int i = 0; i < FLIP_GROUP; i++) begin
          input_valid[i] <= grant_rs ? rs_flip_i[i].valid : sc_flip_i[i].valid;
        end
      end else if (pass_on || !(|input_valid)) begin
        input_full  <= 1'b0;
        input_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      input_flip <= grant_rs ? rs_flip_i : sc_flip_i;
    end
  end

  // Bank, row and half of each flip
  logic [FLIP_GROUP-1:0][MACROS-1:0] input_target;
  logic [FLIP_GROUP-1:0][ ROW_W-1:0] input_row;
  logic [FLIP_GROUP-1:0][BANK_W-1:0] input_bank;

  always_comb begin
    for (int i = 0; i < FLIP_GROUP; i++) begin
      logic [ PRODUCT_W-1:0] product;
      logic [WIN_ADDR_W-1:0] quotient;
      product = PRODUCT_W'(input_flip[i].addr) * ROW_FACTOR;
      quotient = WIN_ADDR_W'(product >> ROW_SHIFT);
      input_row[i] = ROW_W'(quotient);
      input_bank[i] = BANK_W'(input_flip[i].addr - (quotient << 3) - (quotient << 1));
      input_target[i] = MACROS'(1) << {input_bank[i], input_flip[i].bit_index[WORD_BIT_W-1]};
    end
  end

  // Split stage
  logic [FLIP_GROUP-1:0]                 pending;
  logic [FLIP_GROUP-1:0][    MACROS-1:0] target;
  logic [FLIP_GROUP-1:0][     ROW_W-1:0] row;
  logic [FLIP_GROUP-1:0][HALF_BIT_W-1:0] bit_index;
  logic [FLIP_GROUP-1:0]                 taken;

  always_comb begin
    taken = '0;
    for (int m = 0; m < MACROS; m++) begin
      logic [SPACE_W-1:0] granted;
      granted = '0;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        logic [LANE_FLIPS-1:0] aimed;
        logic [LANE_FLIPS-1:0] pick;
        for (int i = 0; i < int'(LANE_FLIPS); i++) begin
          aimed[i] = pending[lane*LANE_FLIPS+i] && target[lane*LANE_FLIPS+i][m];
        end
        pick = aimed & (~aimed + 1'b1);
        push_o[m][lane] = (|aimed) && granted < space_i[m];
        granted = granted + SPACE_W'(push_o[m][lane]);
        push_row_o[m][lane] = '0;
        push_bit_o[m][lane] = '0;
        for (int i = 0; i < int'(LANE_FLIPS); i++) begin
          push_row_o[m][lane] |= pick[i] ? row[lane*LANE_FLIPS+i] : '0;
          push_bit_o[m][lane] |= pick[i] ? bit_index[lane*LANE_FLIPS+i] : '0;
        end
        if (push_o[m][lane]) begin
          taken[lane*LANE_FLIPS+:LANE_FLIPS] |= pick;
        end
      end
    end
  end

  assign split_free = (pending & ~taken) == '0;
  assign pass_on = (|input_valid) && split_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (pass_on) begin
      pending <= input_valid;
    end else begin
      pending <= pending & ~taken;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_on) begin
      target <= input_target;
      row    <= input_row;
      for (int i = 0; i < FLIP_GROUP; i++) begin
        bit_index[i] <= input_flip[i].bit_index[HALF_BIT_W-1:0];
      end
    end
  end

  assign idle_o = !input_full && !(|pending);

`ifndef SYNTHESIS
  a_sc_held :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid_i && !sc_ready_o |=> sc_valid_i);

  a_rs_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid_i && !rs_ready_o |=> rs_valid_i);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_ready_o && rs_ready_o));

  initial begin
    assert (FLIP_GROUP % LANES == 0)
    else $error("flip lanes must divide the group");
  end

  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|input_valid) |-> input_flip_in_range(
      input_valid, input_flip
  ));

  function automatic logic input_flip_in_range(logic [FLIP_GROUP-1:0] valid,
                                               flip_t [FLIP_GROUP-1:0] flips);
    for (int i = 0; i < FLIP_GROUP; i++) begin
      if (valid[i] && 32'(flips[i].addr) >= WIN_WORDS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_split_exact :
  assert property (@(posedge clk) disable iff (!rst_n) (|input_valid) |-> split_matches(
      input_valid, input_flip, input_row, input_bank
  ));

  function automatic logic split_matches(
      logic [FLIP_GROUP-1:0] valid, flip_t [FLIP_GROUP-1:0] flips,
      logic [FLIP_GROUP-1:0][ROW_W-1:0] rows, logic [FLIP_GROUP-1:0][BANK_W-1:0] banks);
    for (int i = 0; i < FLIP_GROUP; i++) begin
      if (valid[i] && 32'(flips[i].addr) != 32'(rows[i]) * WIN_BANKS + 32'(banks[i])) begin
        return 1'b0;
      end
      if (valid[i] && 32'(banks[i]) >= WIN_BANKS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
