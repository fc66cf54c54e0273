// Crossing-update router. Each accepted flip of a group changes one component of set j-1 or
// j+1 by a value that depends only on the decoding component and the half. On the way in,
// every flip gets its target lane and entry and its rank among the flips of its lane. A group
// is picked at once when the router is idle, and otherwise waits in a buffer and then in the
// pick register. Each lane sends one wave of up to four updates a cycle (rank div four, on
// port rank mod four) while its queue in the store is ready, and the group is done once every
// lane has sent its last wave.
module dsn_sched_route #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned DEPTH = 8,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    parameter type result_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned COMP_W = $clog2(COMPS),
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned BLOCK_SIZE = CFG.block_size,
    localparam int unsigned FLIPS_PER_COMP = CFG.t,
    localparam int unsigned GROUP_FLIPS = LANES * FLIPS_PER_COMP
) (
    input logic clk,
    input logic rst_n,
    // The router takes the targets and flips of a result, not its tag or verdicts.
    // verilator lint_off UNUSEDSIGNAL
    input result_t result_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LANES-1:0][FLIPS_PER_COMP-1:0] offered_i,
    output upd_t [LANES-1:0][dsn_sched_pkg::UPD_PORTS-1:0] upd_o,
    input logic [LANES-1:0] lane_ready_i,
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
  localparam int unsigned COUNT_W = $clog2(UPDATES + 1);
  localparam int unsigned PORT_W = $clog2(UPD_PORTS);
  localparam int unsigned WAVE_W = COUNT_W - PORT_W;
  localparam int unsigned UPD_W = $bits(upd_t);

  // Crossing deltas by decoding component, into set j+1 for a row-half flip (offset 0) and
  // into set j-1 for a column-half flip (offset BLOCK_SIZE)
  function automatic logic [COMPS-1:0][STATE_W-1:0] delta_table(int unsigned offset);
    logic [COMPS-1:0][STATE_W-1:0] table_out;
    // A smaller state leaves the top bits of the position state unused.
    // verilator lint_off UNUSEDSIGNAL
    logic [dsn_fec_pkg::STATE_W-1:0] state;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned c = 0; c < COMPS; c++) begin
      state = position_state(CFG, offset + c);
      table_out[c] = (c < BLOCK_SIZE) ? state[STATE_W-1:0] : '0;
    end
    return table_out;
  endfunction

  localparam logic [COMPS-1:0][STATE_W-1:0] ROW_DELTA = delta_table(0);
  localparam logic [COMPS-1:0][STATE_W-1:0] COL_DELTA = delta_table(BLOCK_SIZE);

  if ((DEPTH & (DEPTH - 1)) != 0 || (UPD_PORTS & (UPD_PORTS - 1)) != 0) begin : g_depth_check
    $error("dsn_sched_route depth and port count must be powers of two");
  end

  function automatic logic [COUNT_W-1:0] count_ones(logic [UPDATES-1:0] bits);
    logic [UPDATES-1:0][COUNT_W-1:0] sum;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      sum[index] = COUNT_W'(bits[index]);
    end
    for (int unsigned span = 1; span < UPDATES; span = span * 2) begin
      for (int unsigned index = 0; index + span < UPDATES; index = index + 2 * span) begin
        sum[index] = sum[index] + sum[index+span];
      end
    end
    return sum[0];
  endfunction

  // A group as it is kept
  typedef struct packed {
    slot_t                           slot;
    slot_t                           prev_slot;
    slot_t                           next_slot;
    logic                            has_prev;
    logic                            has_next;
    logic [GROUP_W-1:0]              group;
    logic [UPDATES-1:0]              offered;
    logic [UPDATES-1:0]              valid;
    logic [UPDATES-1:0]              column_half;
    logic [UPDATES-1:0][LANE_W-1:0]  lane;
    logic [UPDATES-1:0][GROUP_W-1:0] entry;
    logic [UPDATES-1:0][PORT_W-1:0]  port;
    logic [UPDATES-1:0][WAVE_W-1:0]  wave;
    logic [LANES-1:0][WAVE_W-1:0]    waves;
  } entry_t;

  // Targets and ranks on the way in. The vetoes come late in the cycle, so ranks and picks
  // follow the flips that the decoders offer, and the vetoes only clear valid bits. A vetoed
  // flip leaves its port empty for one wave. A flip's rank is a popcount of pairwise lane
  // compares, so no count runs through the flips in order. A row position p lands on entry
  // p - BLOCK_SIZE, whose low bits are those of p + ROW_OFFSET (2 at full size), so both
  // targets are formed beside the half compare.
  localparam int unsigned ROW_OFFSET = (1 << COMP_W) - BLOCK_SIZE;

  entry_t incoming;
  logic [UPDATES-1:0][LANES-1:0] hit;

  always_comb begin
    incoming           = '0;
    incoming.slot      = result_i.slot;
    incoming.prev_slot = result_i.prev_slot;
    incoming.next_slot = result_i.next_slot;
    incoming.has_prev  = result_i.has_prev;
    incoming.has_next  = result_i.has_next;
    incoming.group     = result_i.group;
    hit                = '0;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS_PER_COMP; flip++) begin
        int unsigned index;
        // verilator lint_off UNUSEDSIGNAL
        // Targets are below the block size, so the top position bits only set the half.
        logic [COMP_POS_W-1:0] position;
        // verilator lint_on UNUSEDSIGNAL
        logic column_half;
        logic has_set;
        logic [COMP_W-1:0] column_target;
        logic [COMP_W-1:0] row_target;
        logic [COMP_W-1:0] target;
        index = lane * FLIPS_PER_COMP + flip;
        position = result_i.flip_position[lane][flip];
        column_half = position < COMP_POS_W'(BLOCK_SIZE);
        column_target = position[COMP_W-1:0];
        row_target = position[COMP_W-1:0] + COMP_W'(ROW_OFFSET);
        target = column_half ? column_target : row_target;
        // a set that has no slot takes no crossing update
        has_set = column_half ? result_i.has_prev : result_i.has_next;
        incoming.offered[index] = offered_i[lane][flip] && has_set;
        incoming.valid[index] = result_i.flip_valid[lane][flip] && has_set;
        incoming.column_half[index] = column_half;
        incoming.lane[index] = target[LANE_W-1:0];
        incoming.entry[index] = target[COMP_W-1:LANE_W];
        for (int unsigned other = 0; other < LANES; other++) begin
          hit[index][other] = incoming.offered[index] && (column_half
              ? column_target[LANE_W-1:0] == LANE_W'(other)
              : row_target[LANE_W-1:0] == LANE_W'(other));
        end
      end
    end

    for (int unsigned index = 0; index < UPDATES; index++) begin
      logic [UPDATES-1:0] earlier;
      logic [COUNT_W-1:0] rank;
      earlier = '0;
      for (int unsigned other = 0; other < index; other++) begin
        earlier[other] = incoming.offered[other] && incoming.lane[other] == incoming.lane[index];
      end
      rank = count_ones(earlier);
      incoming.port[index] = rank[PORT_W-1:0];
      incoming.wave[index] = rank[COUNT_W-1:PORT_W];
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [UPDATES-1:0] in_lane;
      for (int unsigned index = 0; index < UPDATES; index++) begin
        in_lane[index] = incoming.offered[index] && incoming.lane[index] == LANE_W'(lane);
      end
      incoming.waves[lane] = WAVE_W'((count_ones(in_lane) + COUNT_W'(UPD_PORTS - 1)) >> PORT_W);
    end
  end

  // Ranks for a direct pick. Only the first wave leaves in the cycle of arrival, so a flip
  // needs to know no more than whether 0, 1, 2, 3 or at least 4 earlier flips share its
  // lane. We count that as a tally (bit k set for at least k + 1) in a prefix over the 16
  // decoder lanes, which is far shorter than the full popcount.
  typedef logic [UPD_PORTS-1:0] tally_t;
  localparam int unsigned PREFIX_LEVELS = $clog2(LANES);

  function automatic tally_t tally_add(tally_t left, tally_t right);
    tally_t sum;
    for (int unsigned bit_index = 0; bit_index < UPD_PORTS; bit_index++) begin
      sum[bit_index] = left[bit_index] || right[bit_index];
      for (int unsigned low = 0; low < bit_index; low++) begin
        sum[bit_index] = sum[bit_index] || (left[low] && right[bit_index-1-low]);
      end
    end
    return sum;
  endfunction

  logic [LANES-1:0][UPD_PORTS-1:0][UPDATES-1:0] direct_chosen;
  logic [LANES-1:0]                             direct_any;
  logic [LANES-1:0]                             direct_over;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tally
    tally_t [PREFIX_LEVELS:0][LANES-1:0] prefix;
    logic   [    UPDATES-1:0]            over;

    // Kogge-Stone prefix over the decoder lanes, three flips each
    for (genvar source = 0; source < LANES; source++) begin : g_source
      logic   [FLIPS_PER_COMP-1:0] source_hit;
      tally_t [FLIPS_PER_COMP-1:0] seen;
      tally_t [  FLIPS_PER_COMP:0] total;

      assign total[0] = '0;

      for (genvar flip = 0; flip < FLIPS_PER_COMP; flip++) begin : g_flip
        localparam int unsigned INDEX = source * FLIPS_PER_COMP + flip;
        logic [UPD_PORTS:0] at_least;

        assign source_hit[flip] = hit[INDEX][lane];
        if (flip + 1 < int'(FLIPS_PER_COMP)) begin : g_next
          assign seen[flip+1] = tally_add(seen[flip], tally_t'(source_hit[flip]));
        end
        assign total[flip+1] = tally_add(total[flip], tally_t'(source_hit[flip]));
        assign at_least = {seen[flip], 1'b1};
        for (genvar port = 0; port < UPD_PORTS; port++) begin : g_port
          assign direct_chosen[lane][port][INDEX] = source_hit[flip] && at_least[port]
              && !at_least[port+1];
        end
        assign over[INDEX] = source_hit[flip] && seen[flip][UPD_PORTS-1];
      end

      if (source == 0) begin : g_first
        assign seen[0] = '0;
      end else begin : g_later
        assign seen[0] = prefix[PREFIX_LEVELS][source-1];
      end

      assign prefix[0][source] = total[FLIPS_PER_COMP];
    end

    for (genvar level = 0; level < PREFIX_LEVELS; level++) begin : g_level
      for (genvar source = 0; source < LANES; source++) begin : g_span
        if (source < (1 << level)) begin : g_copy
          assign prefix[level+1][source] = prefix[level][source];
        end else begin : g_add
          assign prefix[level+1][source] = tally_add(
              prefix[level][source-(1<<level)], prefix[level][source]
          );
        end
      end
    end

    assign direct_any[lane]  = prefix[PREFIX_LEVELS][LANES-1][0];
    assign direct_over[lane] = |over;
  end

  // Group buffer. An arriving group is picked at once when the buffer and the pick register
  // are empty, and goes straight into the pick register when only the buffer is.
  logic                 pick_valid_q  /*verilator public_flat_rd*/;
  logic                 pop;
  logic                 pick_pop;
  entry_t [  DEPTH-1:0] buffer_q;
  logic   [  PTR_W-1:0] read_q;
  logic   [  PTR_W-1:0] write_q;
  logic   [LEVEL_W-1:0] level_q  /*verilator public_flat_rd*/;
  logic                 direct;
  logic                 bypass;
  logic                 push;
  logic                 load;

  assign direct = result_i.valid && level_q == '0 && !pick_valid_q;
  // A direct pick never meets the buffer or the pick register, so these take the pop of the
  // pick register alone and stay off the path of the arriving ranks
  assign bypass = result_i.valid && level_q == '0 && pick_valid_q && pick_pop;
  assign push   = result_i.valid && !direct && !bypass;
  assign load   = level_q != '0 && (!pick_valid_q || pick_pop);

  always_ff @(posedge clk) begin
    if (push) begin
      buffer_q[write_q] <= incoming;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      level_q <= '0;
    end else begin
      read_q  <= read_q + PTR_W'(load);
      write_q <= write_q + PTR_W'(push);
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(load);
    end
  end

  // A group with its deltas
  typedef struct packed {
    slot_t                          slot;
    slot_t                          prev_slot;
    slot_t                          next_slot;
    logic                           has_prev;
    logic                           has_next;
    logic [UPDATES-1:0]             offered;
    logic [UPDATES-1:0]             valid;
    logic [UPDATES-1:0][LANE_W-1:0] lane;
    logic [UPDATES-1:0][PORT_W-1:0] port;
    logic [UPDATES-1:0][WAVE_W-1:0] wave;
    upd_t [UPDATES-1:0]             update;
    logic [LANES-1:0][WAVE_W-1:0]   waves;
  } pick_t;

  function automatic pick_t pick_of(entry_t group);
    pick_t pick;
    pick           = '0;
    pick.slot      = group.slot;
    pick.prev_slot = group.prev_slot;
    pick.next_slot = group.next_slot;
    pick.has_prev  = group.has_prev;
    pick.has_next  = group.has_next;
    pick.offered   = group.offered;
    pick.valid     = group.valid;
    pick.lane      = group.lane;
    pick.port      = group.port;
    pick.wave      = group.wave;
    pick.waves     = group.waves;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      logic [COMP_W-1:0] source;
      source = {group.group, LANE_W'(index / FLIPS_PER_COMP)};
      pick.update[index].valid = 1'b1;
      pick.update[index].slot = group.column_half[index] ? group.prev_slot : group.next_slot;
      pick.update[index].entry = group.entry[index];
      pick.update[index].value = group.column_half[index] ? COL_DELTA[source] : ROW_DELTA[source];
    end
    return pick;
  endfunction

  // The arriving group and the buffer head each take their own delta lookup, so the buffer
  // multiplexer stays off the path of a direct pick.
  pick_t direct_pick;
  pick_t head_pick;

  assign direct_pick = pick_of(incoming);
  assign head_pick   = pick_of(buffer_q[read_q]);

  // Pick, from the register or from the arriving group. Lane readiness is sampled a cycle
  // before the pick and the updates leave from registers a cycle after it, which the store
  // covers with two cycles of margin on its ready.
  pick_t                                         pick_q;
  logic                                          current_valid;
  logic  [LANES-1:0][   WAVE_W-1:0]              wave_q;
  logic  [LANES-1:0]                             ready_q;
  logic  [LANES-1:0]                             pick_send;
  logic  [LANES-1:0]                             pick_finish;
  logic  [LANES-1:0]                             direct_send;
  logic  [LANES-1:0]                             direct_finish;
  logic  [LANES-1:0]                             send;
  logic  [LANES-1:0][UPD_PORTS-1:0][UPDATES-1:0] pick_chosen;
  upd_t  [LANES-1:0][UPD_PORTS-1:0]              pick_upd;
  upd_t  [LANES-1:0][UPD_PORTS-1:0]              direct_upd;
  upd_t  [LANES-1:0][UPD_PORTS-1:0]              upd_d;
  upd_t  [LANES-1:0][UPD_PORTS-1:0]              upd_q;

  assign current_valid = direct || pick_valid_q;

  // A direct pick finds every wave counter at zero
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic more;
      more = pick_valid_q && wave_q[lane] < pick_q.waves[lane];
      pick_send[lane] = more && ready_q[lane];
      pick_finish[lane] = !more
          || (pick_send[lane] && wave_q[lane] + WAVE_W'(32'd1) == pick_q.waves[lane]);
      direct_send[lane] = direct_any[lane] && ready_q[lane];
      direct_finish[lane] = !direct_any[lane] || (ready_q[lane] && !direct_over[lane]);
    end
  end

  assign send     = direct ? direct_send : pick_send;
  assign pick_pop = pick_valid_q && pick_finish == '1;
  assign pop      = direct ? direct_finish == '1 : pick_pop;

  // Each output port is an AND-OR over the flips that chose it. The valid bit comes from the
  // accepted flips alone, which arrive last.
  function automatic upd_t upd_select(logic [UPDATES-1:0] chosen, upd_t [UPDATES-1:0] update,
                                      logic [UPDATES-1:0] valid);
    upd_t upd;
    upd = '0;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      upd = upd | (update[index] & {UPD_W{chosen[index]}});
    end
    upd.valid = |(chosen & valid);
    return upd;
  endfunction

  always_comb begin
    pick_chosen = '0;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      logic [LANE_W-1:0] lane;
      lane = pick_q.lane[index];
      if (pick_q.offered[index] && pick_send[lane] && pick_q.wave[index] == wave_q[lane]) begin
        pick_chosen[lane][pick_q.port[index]][index] = 1'b1;
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        pick_upd[lane][port] = upd_select(pick_chosen[lane][port], pick_q.update, pick_q.valid);
        direct_upd[lane][port] = ready_q[lane] ?
            upd_select(direct_chosen[lane][port], direct_pick.update, direct_pick.valid) : '0;
        upd_d[lane][port] = direct ? direct_upd[lane][port] : pick_upd[lane][port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load || bypass || direct) begin
      pick_q <= load ? head_pick : direct_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      wave_q       <= '0;
      ready_q      <= '0;
      upd_q        <= '0;
    end else begin
      pick_valid_q <= load || bypass || (current_valid && !pop);
      ready_q      <= lane_ready_i;
      upd_q        <= upd_d;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        wave_q[lane] <= pop ? '0 : wave_q[lane] + WAVE_W'(send[lane]);
      end
    end
  end

  assign upd_o = upd_q;

  // A group is done in the cycle its last updates leave for the queues
  logic  done_q;
  slot_t done_prev_q;
  slot_t done_next_q;
  logic  done_has_prev_q;
  logic  done_has_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q          <= 1'b0;
      done_prev_q     <= '0;
      done_next_q     <= '0;
      done_has_prev_q <= 1'b0;
      done_has_next_q <= 1'b0;
    end else begin
      done_q          <= pop;
      done_prev_q     <= direct ? result_i.prev_slot : pick_q.prev_slot;
      done_next_q     <= direct ? result_i.next_slot : pick_q.next_slot;
      done_has_prev_q <= direct ? result_i.has_prev : pick_q.has_prev;
      done_has_next_q <= direct ? result_i.has_next : pick_q.has_next;
    end
  end

  assign done_o          = done_q;
  assign done_prev_o     = done_prev_q;
  assign done_next_o     = done_next_q;
  assign done_has_prev_o = done_has_prev_q;
  assign done_has_next_o = done_has_next_q;

  assign empty_o         = level_q == '0 && !pick_valid_q && !done_q;

`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  pick_t current;
  // verilator lint_on UNUSEDSIGNAL

  assign current = direct ? direct_pick : pick_q;

  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level_q < LEVEL_W'(DEPTH) || load);

  // The vetoes only take flips away
  vetoes_only_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_i.valid |-> (result_i.flip_valid & ~offered_i) == '0);

  // Every port of a lane takes at most one flip a cycle
  logic assert_ports_distinct;
  always_comb begin
    assert_ports_distinct = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if ($countones(pick_chosen[lane][port]) > 1) assert_ports_distinct = 1'b0;
        if ($countones(direct_chosen[lane][port]) > 1) assert_ports_distinct = 1'b0;
      end
    end
  end

  ports_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_ports_distinct);

  // The tally of a direct pick agrees with the full ranks of the arriving group
  logic assert_tally;
  always_comb begin
    assert_tally = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (direct_over[lane] != (incoming.waves[lane] > WAVE_W'(32'd1))) assert_tally = 1'b0;
      if (direct_any[lane] != (incoming.waves[lane] != '0)) assert_tally = 1'b0;
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        for (int unsigned index = 0; index < UPDATES; index++) begin
          if (direct_chosen[lane][port][index] != (incoming.offered[index]
              && incoming.lane[index] == LANE_W'(lane) && incoming.wave[index] == '0
              && incoming.port[index] == PORT_W'(port))) begin
            assert_tally = 1'b0;
          end
        end
      end
    end
  end

  direct_tally_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_tally);

  idle_waves_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid_q |-> wave_q == '0);

  // Every valid flip of a group leaves exactly once before the group is done
  int unsigned assert_sent_q;
  int unsigned assert_sent_now;
  always_comb begin
    assert_sent_now = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if (upd_d[lane][port].valid) assert_sent_now++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_sent_q <= 0;
    end else begin
      assert_sent_q <= pop ? 0 : assert_sent_q + assert_sent_now;
    end
  end

  int unsigned assert_group_flips;
  always_comb begin
    assert_group_flips = 0;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      if (current.valid[index]) assert_group_flips++;
    end
  end

  all_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> assert_sent_q + assert_sent_now == assert_group_flips);

  // Crossing updates go to the neighbours of the decoded set only
  logic assert_neighbours;
  always_comb begin
    assert_neighbours = 1'b1;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      if (current_valid && current.valid[index] && current.update[index].slot == current.slot) begin
        assert_neighbours = 1'b0;
      end
    end
  end

  neighbours_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_neighbours);
`endif

endmodule
