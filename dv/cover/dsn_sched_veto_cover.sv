// Cover points of the result stage: every kind of veto
module dsn_sched_veto_cover #(
    parameter type ctx_t,
    parameter int unsigned LANES,
    parameter int unsigned COMPS,
    localparam int unsigned COMP_W = $clog2(COMPS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input dsn_fec_pkg::bch_resp_t [LANES-1:0] resp_q,
    input ctx_t                               ctx_q,
    input logic                   [COMPS-1:0] captured_prev,
    input logic                   [COMPS-1:0] captured_next
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  logic block_column;
  logic block_row;
  logic crossing_prev;
  logic crossing_next;
  logic check_bits;

  always_comb begin
    block_column  = 1'b0;
    block_row     = 1'b0;
    crossing_prev = 1'b0;
    crossing_next = 1'b0;
    check_bits    = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (ctx_q.valid && resp_q[lane].status == DEC_FAIL_CHECK) check_bits = 1'b1;
      for (int unsigned flip = 0; flip < BCH_T; flip++) begin
        logic [COMP_POS_W-1:0] position;
        logic [COMP_POS_W-1:0] row_position;
        position = resp_q[lane].flip_position[flip];
        row_position = position - COMP_POS_W'(BLOCK_SIZE);
        if (ctx_q.valid && resp_q[lane].status == DEC_CORRECTED && resp_q[lane].flip_valid[flip]) begin
          if (position < COMP_POS_W'(BLOCK_SIZE)) begin
            if (!ctx_q.col_ok) block_column = 1'b1;
            if (ctx_q.veto_prev && !captured_prev[position[COMP_W-1:0]]) crossing_prev = 1'b1;
          end else begin
            if (!ctx_q.row_ok) block_row = 1'b1;
            if (ctx_q.veto_next && !captured_next[row_position[COMP_W-1:0]]) crossing_next = 1'b1;
          end
        end
      end
    end
  end

  // A flip into a block that may not change, on either side
  c_veto_block_column :
  cover property (@(posedge clk) disable iff (!rst_n) block_column);

  c_veto_block_row :
  cover property (@(posedge clk) disable iff (!rst_n) block_row);

  // A crossing into a component that was zero at the pass start
  c_veto_crossing_prev :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_prev);

  c_veto_crossing_next :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_next);

  // A miscorrection caught by the two extra check bits
  c_veto_check_bits :
  cover property (@(posedge clk) disable iff (!rst_n) check_bits);

endmodule

bind dsn_sched_veto dsn_sched_veto_cover #(
    .ctx_t(ctx_t),
    .LANES(LANES),
    .COMPS(COMPS)
) u_cover (.*);
