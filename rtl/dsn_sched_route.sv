// Crossing-update router. Each accepted flip of a group changes one component of set j-1 or
// j+1 by a value that depends only on the decoding component and the half, read from two
// constant tables. Every lane takes up to four updates of the group at the head a cycle, so a
// group whose flips crowd one lane stays at the head for more cycles while later groups wait.
module dsn_sched_route #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned DEPTH = 8,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    parameter type result_t = dsn_sched_pkg::group_result_t
) (
    input logic clk,
    input logic rst_n,
    input result_t result_i,
    output upd_t [dsn_sched_pkg::LANES-1:0][dsn_sched_pkg::UPD_PORTS-1:0] upd_o,
    input logic [dsn_sched_pkg::LANES-1:0] lane_ready_i,
    output logic done_o,
    output dsn_sched_pkg::slot_t done_prev_o,
    output dsn_sched_pkg::slot_t done_next_o,
    output logic done_has_prev_o,
    output logic done_has_next_o,
    output logic empty_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned UPDATES = GROUP_FLIPS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PICK_W = $clog2(UPD_PORTS + 1);
  localparam logic [COMPS-1:0][STATE_W-1:0] ROW_DELTA = row_delta_table();
  localparam logic [COMPS-1:0][STATE_W-1:0] COL_DELTA = col_delta_table();

  if ((DEPTH & (DEPTH - 1)) != 0 || CFG.lanes != LANES) begin : g_depth_check
    $error("dsn_sched_route depth must be a power of two");
  end

  // Result buffer
  result_t [  DEPTH-1:0] buffer_q;
  logic    [  PTR_W-1:0] head_q;
  logic    [  PTR_W-1:0] tail_q;
  logic    [LEVEL_W-1:0] level_q;
  logic                  pop;
  // The router reads the flips and targets of the head, not its own slot, tag or verdicts.
  // verilator lint_off UNUSEDSIGNAL
  result_t               head;
  // verilator lint_on UNUSEDSIGNAL

  assign head = buffer_q[head_q];

  always_ff @(posedge clk) begin
    if (result_i.valid) begin
      buffer_q[tail_q] <= result_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(result_i.valid);
      level_q <= level_q + LEVEL_W'(result_i.valid) - LEVEL_W'(pop);
    end
  end

  // Updates of the head group
  logic [UPDATES-1:0]             update_valid;
  logic [UPDATES-1:0][LANE_W-1:0] update_lane;
  upd_t [UPDATES-1:0]             update;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS_PER_COMP; flip++) begin
        int unsigned index;
        logic [COMP_POS_W-1:0] position;
        // verilator lint_off UNUSEDSIGNAL
        // Targets are below 510, so their top bits are zero.
        logic [COMP_POS_W-1:0] target;
        // verilator lint_on UNUSEDSIGNAL
        logic column_half;
        logic [COMP_W-1:0] source;
        index = lane * FLIPS_PER_COMP + flip;
        position = head.flip_position[lane][flip];
        column_half = position < COMP_POS_W'(BLOCK_SIZE);
        target = column_half ? position : position - COMP_POS_W'(BLOCK_SIZE);
        source = {head.group, LANE_W'(lane)};
        // a set that has no slot takes no crossing update
        update_valid[index] = level_q != '0 && head.flip_valid[lane][flip]
            && (column_half ? head.has_prev : head.has_next);
        update_lane[index] = target[LANE_W-1:0];
        update[index].valid = 1'b1;
        update[index].slot = column_half ? head.prev_slot : head.next_slot;
        update[index].entry = target[COMP_W-1:LANE_W];
        update[index].value = column_half ? COL_DELTA[source] : ROW_DELTA[source];
      end
    end
  end

  // Up to four a lane a cycle
  logic [UPDATES-1:0] done_q;
  logic [UPDATES-1:0] taken;

  always_comb begin
    upd_o = '0;
    taken = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [PICK_W-1:0] picked;
      picked = '0;
      for (int unsigned index = 0; index < UPDATES; index++) begin
        if (lane_ready_i[lane] && update_valid[index] && !done_q[index]
            && update_lane[index] == LANE_W'(lane) && picked < PICK_W'(UPD_PORTS)) begin
          upd_o[lane][picked[PICK_W-2:0]] = update[index];
          taken[index] = 1'b1;
          picked += PICK_W'(32'd1);
        end
      end
    end
  end

  assign pop = level_q != '0 && (update_valid & ~done_q & ~taken) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= pop ? '0 : (done_q | taken);
    end
  end

  // A group is done in the cycle its last updates enter the queues
  assign done_o          = pop;
  assign done_prev_o     = head.prev_slot;
  assign done_next_o     = head.next_slot;
  assign done_has_prev_o = head.has_prev;
  assign done_has_next_o = head.has_next;

  assign empty_o         = level_q == '0;

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_i.valid |-> level_q < LEVEL_W'(DEPTH) || pop);

  logic assert_neighbours;
  always_comb begin
    assert_neighbours = 1'b1;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      if (update_valid[index] && update[index].slot == head.slot) assert_neighbours = 1'b0;
    end
  end

  // Crossing updates go to the neighbours of the decoded set only
  neighbours_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_neighbours);

`endif

endmodule
