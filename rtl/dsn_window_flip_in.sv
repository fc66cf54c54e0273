// Flip input of the window. Two producers offer groups of 48 flips, taken in turn when both
// are waiting, into a small group FIFO so that a group is accepted every cycle while the
// split catches up. Rows are found in a decode stage after the FIFO and banks as the group
// enters the split, where every macro with room takes the lowest pending flip aimed at it
// from each of 16 lanes in one cycle. Lane l holds flips l, l + 16 and l + 32, so the flips
// of one component or one corrected byte fall in different lanes.
module dsn_window_flip_in
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    localparam int unsigned GROUP_FLIPS = CFG.lanes * CFG.t,
    localparam int unsigned ROWS = win_rows(CFG),
    localparam int unsigned BANKS = win_words(CFG) / ROWS,
    localparam int unsigned BIT_W = $clog2(CFG.word_width),
    parameter int unsigned MACROS = 2 * BANKS,
    parameter int unsigned LANES = 16,
    parameter int unsigned GROUPS = 4
) (
    input  logic                                                 clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  flip_t [GROUP_FLIPS-1:0]                              sc_flip_i,
    input  logic                                                 sc_valid_i,
    output logic                                                 sc_ready_o,
    input  flip_t [GROUP_FLIPS-1:0]                              rs_flip_i,
    input  logic                                                 rs_valid_i,
    output logic                                                 rs_ready_o,
    output logic  [     MACROS-1:0][LANES-1:0]                   push_o,
    output logic  [     MACROS-1:0][LANES-1:0][$clog2(ROWS)-1:0] push_row_o,
    output logic  [     MACROS-1:0][LANES-1:0][       BIT_W-2:0] push_bit_o,
    output logic                                                 push_sc_o,
    input  logic  [     MACROS-1:0]                              room_i,
    output logic                                                 sc_idle_o
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned HALF_BIT_W = BIT_W - 1;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned WORDS = win_words(CFG);
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned PRODUCT_W = 24;
  // Row = addr div banks by multiplying with the reciprocal rounded up, 3,277 / 32,768 for
  // 10 banks, exact for addresses below 2,560
  localparam int unsigned ROW_SHIFT = 15;
  localparam logic [PRODUCT_W-1:0] ROW_FACTOR = PRODUCT_W'(((1 << ROW_SHIFT) + BANKS - 1) / BANKS);
  localparam int unsigned LANE_FLIPS = GROUP_FLIPS / LANES;
  localparam int unsigned GROUP_PTR_W = $clog2(GROUPS);
  localparam int unsigned GROUP_COUNT_W = GROUP_PTR_W + 1;

  // Arbitration
  logic prefer_rs;
  logic grant_rs;
  logic accept;
  logic running;
  logic fifo_full;

  assign grant_rs = rs_valid_i && (!sc_valid_i || prefer_rs);
  // Ready comes straight from flops
  assign sc_ready_o = running && !fifo_full && !grant_rs;
  assign rs_ready_o = running && !fifo_full && grant_rs;
  assign accept = (sc_valid_i && sc_ready_o) || (rs_valid_i && rs_ready_o);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      prefer_rs <= 1'b0;
    end else begin
      running <= 1'b1;
      if (sc_valid_i && rs_valid_i && accept) begin
        prefer_rs <= !grant_rs;
      end
    end
  end

  // Group FIFO
  flip_t [       GROUPS-1:0][GROUP_FLIPS-1:0] fifo;
  logic  [  GROUP_PTR_W-1:0]                  fifo_head;
  logic  [  GROUP_PTR_W-1:0]                  fifo_tail;
  logic  [GROUP_COUNT_W-1:0]                  fifo_used;
  logic                                       fifo_pop;
  logic                                       fifo_ready;
  flip_t [  GROUP_FLIPS-1:0]                  head_flip;
  logic  [       GROUPS-1:0]                  fifo_sc;
  logic  [GROUP_COUNT_W-1:0]                  fifo_sc_used;

  assign fifo_ready = fifo_used != '0;
  assign head_flip  = fifo[fifo_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head <= '0;
      fifo_tail <= '0;
      fifo_used <= '0;
      fifo_full <= 1'b0;
      fifo_sc_used <= '0;
    end else begin
      if (accept) begin
        fifo_tail <= fifo_tail + 1'b1;
      end
      fifo_sc_used <= fifo_sc_used + GROUP_COUNT_W'(accept && !grant_rs)
          - GROUP_COUNT_W'(fifo_pop && fifo_sc[fifo_head]);
      if (fifo_pop) begin
        fifo_head <= fifo_head + 1'b1;
      end
      fifo_used <= fifo_used + GROUP_COUNT_W'(accept) - GROUP_COUNT_W'(fifo_pop);
      fifo_full <= fifo_used + GROUP_COUNT_W'(accept) - GROUP_COUNT_W'(fifo_pop)
          == GROUP_COUNT_W'(GROUPS);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      fifo[fifo_tail]    <= grant_rs ? rs_flip_i : sc_flip_i;
      fifo_sc[fifo_tail] <= !grant_rs;
    end
  end

  // Row of each flip at the FIFO head
  logic [GROUP_FLIPS-1:0][ROW_W-1:0] head_row;

  always_comb begin
    for (int i = 0; i < GROUP_FLIPS; i++) begin
      logic [PRODUCT_W-1:0] product;
      product = PRODUCT_W'(head_flip[i].addr) * ROW_FACTOR;
      head_row[i] = ROW_W'(product >> ROW_SHIFT);
    end
  end

  // Decode stage
  logic                                decode_valid;
  logic                                decode_sc;
  flip_t [GROUP_FLIPS-1:0]             decode_flip;
  logic  [GROUP_FLIPS-1:0][ ROW_W-1:0] decode_row;
  logic  [GROUP_FLIPS-1:0][BANK_W-1:0] decode_bank;
  logic  [GROUP_FLIPS-1:0][MACROS-1:0] decode_target;
  logic                                split_load;

  assign fifo_pop = fifo_ready && (!decode_valid || split_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
      decode_sc    <= 1'b0;
    end else if (fifo_pop) begin
      decode_valid <= 1'b1;
      decode_sc    <= fifo_sc[fifo_head];
    end else if (split_load) begin
      decode_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      decode_flip <= head_flip;
      decode_row  <= head_row;
    end
  end

  // Bank = addr - banks x row, only the low bits are needed
  always_comb begin
    for (int i = 0; i < GROUP_FLIPS; i++) begin
      logic [ADDR_W-1:0] row_start;
      row_start = ADDR_W'(decode_row[i]) * ADDR_W'(BANKS);
      decode_bank[i] = BANK_W'(decode_flip[i].addr - row_start);
      decode_target[i] = MACROS'(1) << {decode_bank[i], decode_flip[i].bit_index[BIT_W-1]};
    end
  end

  // Split stage
  logic [GROUP_FLIPS-1:0]                 pending;
  logic [GROUP_FLIPS-1:0][    MACROS-1:0] target;
  logic [GROUP_FLIPS-1:0][     ROW_W-1:0] row;
  logic [GROUP_FLIPS-1:0][HALF_BIT_W-1:0] bit_index;
  logic [GROUP_FLIPS-1:0]                 taken;
  logic                                   split_free;
  logic                                   split_sc;

  always_comb begin
    taken = '0;
    for (int m = 0; m < MACROS; m++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        logic [LANE_FLIPS-1:0] aimed;
        logic [LANE_FLIPS-1:0] pick;
        for (int i = 0; i < int'(LANE_FLIPS); i++) begin
          aimed[i] = pending[i*LANES+lane] && target[i*LANES+lane][m];
        end
        pick = aimed & (~aimed + 1'b1);
        push_o[m][lane] = (|aimed) && room_i[m];
        push_row_o[m][lane] = '0;
        push_bit_o[m][lane] = '0;
        for (int i = 0; i < int'(LANE_FLIPS); i++) begin
          push_row_o[m][lane] |= pick[i] ? row[i*LANES+lane] : '0;
          push_bit_o[m][lane] |= pick[i] ? bit_index[i*LANES+lane] : '0;
          if (push_o[m][lane] && pick[i]) begin
            taken[i*LANES+lane] = 1'b1;
          end
        end
      end
    end
  end

  assign split_free = (pending & ~taken) == '0;
  assign split_load = decode_valid && split_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= '0;
      split_sc <= 1'b0;
    end else if (split_load) begin
      split_sc <= decode_sc;
      for (int i = 0; i < GROUP_FLIPS; i++) begin
        pending[i] <= decode_flip[i].valid;
      end
    end else begin
      pending <= pending & ~taken;
    end
  end

  always_ff @(posedge clk) begin
    if (split_load) begin
      target <= decode_target;
      row    <= decode_row;
      for (int i = 0; i < GROUP_FLIPS; i++) begin
        bit_index[i] <= decode_flip[i].bit_index[HALF_BIT_W-1:0];
      end
    end
  end

  assign push_sc_o = split_sc;
  assign sc_idle_o = fifo_sc_used == '0 && !(decode_valid && decode_sc) && !(split_sc && |pending);

`ifndef SYNTHESIS
  a_sc_held :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid_i && !sc_ready_o |=> sc_valid_i);

  a_rs_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid_i && !rs_ready_o |=> rs_valid_i);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_ready_o && rs_ready_o));

  a_sc_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_sc_used <= fifo_used);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_used) <= GROUPS && fifo_full == (32'(fifo_used) == GROUPS));

  for (genvar m = 0; m < MACROS; m++) begin : g_room_check
    a_no_push_without_room :
    assert property (@(posedge clk) disable iff (!rst_n) !room_i[m] |-> push_o[m] == '0);
  end

  initial begin
    assert (GROUP_FLIPS % LANES == 0)
    else $error("flip lanes must divide the group");
    assert (GROUPS == (1 << GROUP_PTR_W))
    else $error("group FIFO depth must be a power of two");
  end

  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ready |-> flips_in_range(head_flip));

  function automatic logic flips_in_range(flip_t [GROUP_FLIPS-1:0] flips);
    for (int i = 0; i < GROUP_FLIPS; i++) begin
      if (flips[i].valid && 32'(flips[i].addr) >= WORDS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_split_exact :
  assert property (@(posedge clk) disable iff (!rst_n) decode_valid |-> split_matches(
      decode_flip, decode_row, decode_bank
  ));

  function automatic logic split_matches(flip_t [GROUP_FLIPS-1:0] flips,
                                         logic [GROUP_FLIPS-1:0][ROW_W-1:0] rows,
                                         logic [GROUP_FLIPS-1:0][BANK_W-1:0] banks);
    for (int i = 0; i < GROUP_FLIPS; i++) begin
      if (flips[i].valid && 32'(flips[i].addr) != 32'(rows[i]) * BANKS + 32'(banks[i])) begin
        return 1'b0;
      end
      if (flips[i].valid && 32'(banks[i]) >= BANKS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
