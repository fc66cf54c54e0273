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
    // The router takes the targets and flips of a result, not its tag or verdicts.
    // verilator lint_off UNUSEDSIGNAL
    input result_t result_i,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(UPD_PORTS + 1);
  localparam int unsigned PREFIX_STEPS = $clog2(LANES);
  localparam logic [COMPS-1:0][STATE_W-1:0] ROW_DELTA = row_delta_table();
  localparam logic [COMPS-1:0][STATE_W-1:0] COL_DELTA = col_delta_table();

  if ((DEPTH & (DEPTH - 1)) != 0 || CFG.lanes != LANES) begin : g_depth_check
    $error("dsn_sched_route depth must be a power of two");
  end

  // Result buffer. Each flip is kept as its half and crossing target, found on the way in,
  // so that the position compare is off the path from the head to the pick.
  typedef struct packed {
    slot_t                                            slot;
    slot_t                                            prev_slot;
    slot_t                                            next_slot;
    logic                                             has_prev;
    logic                                             has_next;
    logic [GROUP_W-1:0]                               group;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0]             flip_valid;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0]             column_half;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0][COMP_W-1:0] target;
  } entry_t;

  entry_t [  DEPTH-1:0] buffer_q;
  logic   [  PTR_W-1:0] head_q;
  logic   [  PTR_W-1:0] tail_q;
  logic   [LEVEL_W-1:0] level_q;
  logic                 pop;
  entry_t               head;
  entry_t               incoming;

  always_comb begin
    incoming            = '0;
    incoming.slot       = result_i.slot;
    incoming.prev_slot  = result_i.prev_slot;
    incoming.next_slot  = result_i.next_slot;
    incoming.has_prev   = result_i.has_prev;
    incoming.has_next   = result_i.has_next;
    incoming.group      = result_i.group;
    incoming.flip_valid = result_i.flip_valid;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS_PER_COMP; flip++) begin
        logic [COMP_POS_W-1:0] position;
        // verilator lint_off UNUSEDSIGNAL
        // Targets are below 510, so their top bits are zero.
        logic [COMP_POS_W-1:0] target;
        // verilator lint_on UNUSEDSIGNAL
        position = result_i.flip_position[lane][flip];
        incoming.column_half[lane][flip] = position < COMP_POS_W'(BLOCK_SIZE);
        target = incoming.column_half[lane][flip] ? position : position - COMP_POS_W'(BLOCK_SIZE);
        incoming.target[lane][flip] = target[COMP_W-1:0];
      end
    end
  end

  assign head = buffer_q[head_q];

  always_ff @(posedge clk) begin
    if (result_i.valid) begin
      buffer_q[tail_q] <= incoming;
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
        logic [COMP_W-1:0] target;
        logic column_half;
        logic [COMP_W-1:0] source;
        index = lane * FLIPS_PER_COMP + flip;
        column_half = head.column_half[lane][flip];
        target = head.target[lane][flip];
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

  // Up to four a lane a cycle, the first pending ones in index order. An update's port is
  // the number of pending updates before it in its lane, counted per decoding component and
  // then through a four-step prefix over the components, because a plain running count over
  // all 48 updates was far too deep for one cycle. Counts saturate at five.
  logic [UPDATES-1:0] done_q;
  logic [UPDATES-1:0] taken;

  function automatic logic [COUNT_W-1:0] add_saturated(logic [COUNT_W-1:0] left,
                                                       logic [COUNT_W-1:0] right);
    logic [COUNT_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum > {1'b0, COUNT_MAX}) ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  logic [LANES-1:0][   UPDATES-1:0]                           pending;
  logic [LANES-1:0][PREFIX_STEPS:0][  LANES-1:0][COUNT_W-1:0] prefix;
  logic [LANES-1:0][   UPDATES-1:0][COUNT_W-1:0]              rank;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned index = 0; index < UPDATES; index++) begin
        pending[lane][index] = update_valid[index] && !done_q[index]
            && update_lane[index] == LANE_W'(lane);
      end

      // pending updates of each component, then inclusive prefix sums over the components
      for (int unsigned source = 0; source < LANES; source++) begin
        prefix[lane][0][source] = '0;
        for (int unsigned flip = 0; flip < FLIPS_PER_COMP; flip++) begin
          prefix[lane][0][source] += COUNT_W'(pending[lane][source*FLIPS_PER_COMP+flip]);
        end
      end
      for (int unsigned step = 0; step < PREFIX_STEPS; step++) begin
        for (int unsigned source = 0; source < LANES; source++) begin
          if (source >= (1 << step)) begin
            prefix[lane][step+1][source] =
                add_saturated(prefix[lane][step][source], prefix[lane][step][source-(1<<step)]);
          end else begin
            prefix[lane][step+1][source] = prefix[lane][step][source];
          end
        end
      end

      for (int unsigned source = 0; source < LANES; source++) begin
        logic [COUNT_W-1:0] earlier;
        earlier = (source == 0) ? '0 : prefix[lane][PREFIX_STEPS][source-1];
        for (int unsigned flip = 0; flip < FLIPS_PER_COMP; flip++) begin
          rank[lane][source*FLIPS_PER_COMP+flip] = earlier;
          earlier = add_saturated(earlier, COUNT_W'(pending[lane][source*FLIPS_PER_COMP+flip]));
        end
      end
    end
  end

  always_comb begin
    upd_o = '0;
    taken = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned index = 0; index < UPDATES; index++) begin
        if (lane_ready_i[lane] && pending[lane][index]
            && rank[lane][index] < COUNT_W'(UPD_PORTS)) begin
          taken[index] = 1'b1;
        end
      end
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        for (int unsigned index = 0; index < UPDATES; index++) begin
          if (lane_ready_i[lane] && pending[lane][index]
              && rank[lane][index] == COUNT_W'(port)) begin
            upd_o[lane][port] |= update[index];
          end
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
