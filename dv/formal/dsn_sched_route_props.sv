// Crossing-update router at the formal size. For one watched target (slot and component) the
// wrapper adds up the crossing deltas of every accepted flip, from its own GF(2^5)
// arithmetic, and the values of every update that the router sends there, and counts both.
// Whenever the router is empty the sums and the counts must agree, so no flip is lost,
// duplicated or sent with the wrong delta on its way to the store queues.
module dsn_sched_route_props #(
    parameter int unsigned DEPTH = 32,
    // Prove the lemmas on an arriving group (1) or on the output ports (2) instead of
    // assuming them
    parameter int unsigned LEMMAS = 0,
    // Prove the router's half of the border to the store instead of the sums
    parameter bit STORE_BORDER = 1'b0,
    // Check the counts of updates as well as their sums
    parameter bit COUNTS = 1'b1,
    // Assert the induction invariants
    parameter bit INVARIANTS = 1'b1,
    localparam dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned BLOCK = CFG.block_size,
    localparam int unsigned COMP_W = $clog2(BLOCK),
    localparam int unsigned FLIPS = CFG.t,
    localparam int unsigned STATE_BITS = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned PORTS = dsn_sched_pkg::UPD_PORTS,
    localparam int unsigned POS_W = dsn_fec_pkg::COMP_POS_W
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     result_valid_i,
    input dsn_sched_pkg::slot_t                                     result_slot_i,
    input dsn_sched_pkg::slot_t                                     result_prev_i,
    input dsn_sched_pkg::slot_t                                     result_next_i,
    input logic                                                     result_has_prev_i,
    input logic                                                     result_has_next_i,
    input logic                 [GROUP_W-1:0]                       result_group_i,
    input logic                 [  LANES-1:0][FLIPS-1:0]            offered_i,
    input logic                 [  LANES-1:0][FLIPS-1:0]            accepted_i,
    input logic                 [  LANES-1:0][FLIPS-1:0][POS_W-1:0] position_i,
    input logic                 [  LANES-1:0]                       lane_ready_i,
    input dsn_sched_pkg::slot_t                                     watch_slot_i,
    input logic                 [ COMP_W-1:0]                       watch_comp_i,
    // The proof follows one bit of the state, held after reset, which stands for every bit.
    // The simulation sums every bit.
    // verilator lint_off UNUSEDSIGNAL
    input logic                 [        3:0]                       watch_bit_i
    // verilator lint_on UNUSEDSIGNAL
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  typedef logic [STATE_BITS-1:0] state_t;

  typedef struct packed {
    logic               valid;
    slot_t              slot;
    logic [GROUP_W-1:0] entry;
    state_t             value;
  } upd_t;

  // The result stage's group result at this size
  typedef struct packed {
    logic                                   valid;
    slot_t                                  slot;
    slot_t                                  prev_slot;
    slot_t                                  next_slot;
    logic                                   has_prev;
    logic                                   has_next;
    tag_t                                   tag;
    logic [GROUP_W-1:0]                     group;
    logic [LANES-1:0]                       accepted;
    logic [LANES-1:0][FLIPS-1:0]            flip_valid;
    logic [LANES-1:0][FLIPS-1:0][POS_W-1:0] flip_position;
  } result_t;

  result_t                        result;
  upd_t    [LANES-1:0][PORTS-1:0] upd;
  logic                           done;
  slot_t                          done_prev;
  slot_t                          done_next;
  logic                           done_has_prev;
  logic                           done_has_next;
  logic                           empty;

  always_comb begin
    result               = '0;
    result.valid         = result_valid_i;
    result.slot          = result_slot_i;
    result.prev_slot     = result_prev_i;
    result.next_slot     = result_next_i;
    result.has_prev      = result_has_prev_i;
    result.has_next      = result_has_next_i;
    result.group         = result_group_i;
    result.flip_valid    = accepted_i;
    result.flip_position = position_i;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result.accepted[lane] = accepted_i[lane] != '0;
    end
  end

  dsn_sched_route #(
      .CFG     (CFG),
      .DEPTH   (DEPTH),
      .upd_t   (upd_t),
      .result_t(result_t)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .result_i       (result),
      .offered_i      (offered_i),
      .upd_o          (upd),
      .lane_ready_i   (lane_ready_i),
      .done_o         (done),
      .done_prev_o    (done_prev),
      .done_next_o    (done_next),
      .done_has_prev_o(done_has_prev),
      .done_has_next_o(done_has_next),
      .empty_o        (empty)
  );

  // The router's half of the border to the store. The other outputs of the scheduler at
  // that border stay idle here. The task that proves it keeps only the invariants that it
  // needs, and the other tasks assume it.
  localparam int unsigned STORE_ROLE = STORE_BORDER ? dsn_link_pkg::LINK_DRIVER
      : dsn_link_pkg::LINK_RECEIVER;

  dsn_border_sched_store #(
      .CFG  (CFG),
      .upd_t(upd_t),
      .ROLE (STORE_ROLE)
  ) u_store_border (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_slot     ('0),
      .tag_mapped   ('0),
      .col_valid    (1'b0),
      .col_slot     ('0),
      .clear_valid  (1'b0),
      .clear_slot   ('0),
      .own          ('0),
      .upd          (upd),
      .arriving_slot('0),
      .lane_ready   (lane_ready_i),
      .slot_busy    ('0)
  );

  // GF(2^5) with x^5 + x^2 + 1
  function automatic logic [4:0] times_alpha(logic [4:0] element);
    return {element[3:0], 1'b0} ^ (element[4] ? 5'b00101 : 5'b00000);
  endfunction

  function automatic logic [4:0] alpha_power(int unsigned exponent);
    logic [4:0] element;
    element = 5'b00001;
    for (int unsigned step = 0; step < exponent % 31; step++) begin
      element = times_alpha(element);
    end
    return element;
  endfunction

  // State of the word with only position q set: S1 = alpha^(29 - q) and S3 = alpha^(3(29 - q))
  // below position 30, P0 for positions 0 to 15 and 30, P1 for 16 to 29 and 31
  function automatic state_t bit_state(int unsigned position);
    state_t state;
    state = '0;
    if (position <= 29) begin
      state[4:0] = alpha_power(29 - position);
      state[9:5] = alpha_power(3 * (29 - position));
    end
    if (position < BLOCK || position == 30) begin
      state[10] = 1'b1;
    end else begin
      state[11] = 1'b1;
    end
    return state;
  endfunction

  // Every component's delta on either side, as constants
  function automatic logic [BLOCK-1:0][STATE_BITS-1:0] delta_table(int unsigned offset);
    logic [BLOCK-1:0][STATE_BITS-1:0] table_out;
    for (int unsigned comp = 0; comp < BLOCK; comp++) begin
      table_out[comp] = bit_state(offset + comp);
    end
    return table_out;
  endfunction

  // A column flip of component c changes set j-1 at position BLOCK + c, a row flip changes
  // set j+1 at position c
  localparam logic [BLOCK-1:0][STATE_BITS-1:0] INTO_PREV = delta_table(BLOCK);
  localparam logic [BLOCK-1:0][STATE_BITS-1:0] INTO_NEXT = delta_table(0);

  // What the accepted flips of this cycle send to the target, and how many they are. The
  // proof sums one watched bit of the state and counts modulo 4, which keeps the solvers
  // away from wide sums; the simulation sums every bit and counts modulo 256.
`ifdef FORMAL
  localparam int unsigned SUM_W = 1;
  localparam int unsigned TALLY_W = 2;

  function automatic logic [SUM_W-1:0] project(state_t value);
    return value[watch_bit_i];
  endfunction
`else
  localparam int unsigned SUM_W = STATE_BITS;
  localparam int unsigned TALLY_W = 8;

  function automatic logic [SUM_W-1:0] project(state_t value);
    return value;
  endfunction
`endif

  typedef logic [SUM_W-1:0] sum_t;

  sum_t               owed;
  logic [TALLY_W-1:0] owed_count;
  logic               vetoed_aimed;

  always_comb begin
    owed         = '0;
    owed_count   = '0;
    vetoed_aimed = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        logic [COMP_W-1:0] source;
        logic [ POS_W-1:0] position;
        logic              into_prev;
        logic              into_next;
        source = COMP_W'(32'(result_group_i) * LANES + lane);
        position = position_i[lane][flip];
        into_prev = position < POS_W'(BLOCK) && result_has_prev_i
            && result_prev_i == watch_slot_i && position[COMP_W-1:0] == watch_comp_i;
        into_next = position >= POS_W'(BLOCK) && result_has_next_i
            && result_next_i == watch_slot_i && position[COMP_W-1:0] == watch_comp_i;
        if (result_valid_i && offered_i[lane][flip] && !accepted_i[lane][flip]
            && (into_prev || into_next)) begin
          vetoed_aimed = 1'b1;
        end
        if (result_valid_i && accepted_i[lane][flip] && into_prev) begin
          owed ^= project(INTO_PREV[source]);
          owed_count += 1'b1;
        end
        if (result_valid_i && accepted_i[lane][flip] && into_next) begin
          owed ^= project(INTO_NEXT[source]);
          owed_count += 1'b1;
        end
      end
    end
  end

  // What the router sends to the target in this cycle
  logic [ LANE_W-1:0] watch_lane;
  logic [GROUP_W-1:0] watch_entry;
  sum_t               sent;
  logic [TALLY_W-1:0] sent_count;

  assign watch_lane  = watch_comp_i[LANE_W-1:0];
  assign watch_entry = watch_comp_i[COMP_W-1:LANE_W];

  always_comb begin
    sent = '0;
    sent_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (upd[lane][port].valid && LANE_W'(lane) == watch_lane
            && upd[lane][port].slot == watch_slot_i && upd[lane][port].entry == watch_entry) begin
          sent ^= project(upd[lane][port].value);
          sent_count += 1'b1;
        end
      end
    end
  end

  // Sums over every earlier cycle, and groups in and out
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2) + 1;

  sum_t               owed_sum;
  sum_t               sent_sum;
  logic [TALLY_W-1:0] owed_tally;
  logic [TALLY_W-1:0] sent_tally;
  logic [COUNT_W-1:0] groups_in;
  logic [COUNT_W-1:0] groups_out;
  logic [COUNT_W-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_sum   <= '0;
      sent_sum   <= '0;
      owed_tally <= '0;
      sent_tally <= '0;
      groups_in  <= '0;
      groups_out <= '0;
    end else begin
      owed_sum   <= owed_sum ^ owed;
      sent_sum   <= sent_sum ^ sent;
      owed_tally <= owed_tally + owed_count;
      sent_tally <= sent_tally + sent_count;
      groups_in  <= groups_in + COUNT_W'(result_valid_i);
      groups_out <= groups_out + COUNT_W'(done);
    end
  end

  assign in_flight = groups_in - groups_out;

  logic settled_ok;
  logic once_ok;
  logic done_ok;
  logic quiet_ok;

  assign settled_ok = !empty || owed_sum == sent_sum;
  assign once_ok    = !empty || owed_tally == sent_tally;
  // The counts wrap, so their difference is checked, which is the groups in flight
  assign done_ok    = 32'(in_flight) <= DEPTH && (!empty || in_flight == '0);

  always_comb begin
    quiet_ok = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (empty && upd[lane][port].valid) quiet_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The issue credit keeps at most DEPTH groups in the router, the vetoes only clear offered
  // flips, the neighbours are legal slots other than the decoded set's own, and the target
  // is held
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (result_valid_i) begin
      assume (32'(in_flight) < DEPTH);
    end
    assume ((accepted_i & ~offered_i) == '0);
    if (result_has_prev_i) begin
      assume (result_prev_i != result_slot_i && result_prev_i < SLOT_W'(SLOTS));
    end
    if (result_has_next_i) begin
      assume (result_next_i != result_slot_i && result_next_i < SLOT_W'(SLOTS));
    end
  end

  // The decoders promise at most t distinct flips below 2 x BLOCK in a corrected response.
  // The router sees the flips of corrected responses only, as offered flips.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_decoder
    bch_req_t  request;
    bch_resp_t response;

    always_comb begin
      request             = '0;
      response            = '0;
      response.valid      = result_valid_i;
      response.status     = offered_i[lane] != '0 ? DEC_CORRECTED : DEC_FAIL_CHECK;
      response.flip_valid = BCH_T'(offered_i[lane]);
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        response.flip_position[flip] = position_i[lane][flip];
      end
    end

    dsn_border_decoder_sched #(
        .CFG          (CFG),
        .ROLE         (dsn_link_pkg::LINK_RECEIVER),
        .WITH_ORDER   (1'b0),
        .WITH_SHAPE   (1'b1),
        .WITH_EXPLAINS(1'b0)
    ) u_border (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (request),
        .resp (response)
    );
  end

  slot_t              held_slot;
  logic  [COMP_W-1:0] held_comp;
  logic  [       3:0] held_bit;

  always_ff @(posedge clk) begin
    held_slot <= watch_slot_i;
    held_comp <= watch_comp_i;
    held_bit  <= watch_bit_i;
  end

  always_comb begin
    assume (32'(watch_bit_i) < STATE_BITS);
    if (!first_cycle) begin
      assume (watch_slot_i == held_slot && watch_comp_i == held_comp && watch_bit_i == held_bit);
    end
  end

  always_comb begin
    if (LEMMAS == 0 && !STORE_BORDER && rst_n) begin
      settled_p : assert (settled_ok);
      if (COUNTS) begin
        once_p : assert (once_ok);
      end
      done_p : assert (done_ok);
      quiet_p : assert (quiet_ok);
    end
  end

  // Induction invariants. Every flip still held in the buffer, the pick register or the
  // output register owes its delta to the target, and the two sums differ by exactly those.
  // A held group keeps the ranks that it was given on the way in, so each offered flip has
  // its own wave and port of its lane, below the wave count of its lane. We state that
  // pairwise rather than as counts, which the solvers find hard.
  localparam int unsigned UPDATES = LANES * FLIPS;
  localparam int unsigned RANK_W = $clog2(UPDATES + 1);
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned WAVE_W = RANK_W - PORT_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  function automatic logic ranked(
      logic [UPDATES-1:0] offered, logic [UPDATES-1:0] valid, logic [UPDATES-1:0][LANE_W-1:0] lane,
      logic [UPDATES-1:0][PORT_W-1:0] port, logic [UPDATES-1:0][WAVE_W-1:0] wave,
      logic [LANES-1:0][WAVE_W-1:0] waves);
    logic ok;
    ok = (valid & ~offered) == '0;
    for (int unsigned index = 0; index < UPDATES; index++) begin
      if (offered[index] && wave[index] >= waves[lane[index]]) ok = 1'b0;
      for (int unsigned other = 0; other < index; other++) begin
        if (offered[index] && offered[other] && lane[other] == lane[index]
            && {wave[other], port[other]} == {wave[index], port[index]}) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  sum_t               held_value;
  logic [TALLY_W-1:0] held_count;
  logic               held_ranked;
  logic               pick_waves_ok;

  always_comb begin
    held_value    = sent;
    held_count    = sent_count;
    held_ranked   = 1'b1;
    pick_waves_ok = 1'b1;

    // buffered groups
    for (int unsigned place = 0; place < DEPTH; place++) begin
      logic [PTR_W-1:0] offset;
      offset = PTR_W'(place) - u_route.read_q;
      if (32'(offset) < 32'(u_route.level_q)) begin
        if (!ranked(
                u_route.buffer_q[place].offered,
                u_route.buffer_q[place].valid,
                u_route.buffer_q[place].lane,
                u_route.buffer_q[place].port,
                u_route.buffer_q[place].wave,
                u_route.buffer_q[place].waves
            )) begin
          held_ranked = 1'b0;
        end
        for (int unsigned index = 0; index < UPDATES; index++) begin
          logic               column_half;
          slot_t              slot;
          logic  [COMP_W-1:0] source;
          column_half = u_route.buffer_q[place].column_half[index];
          slot = column_half ? u_route.buffer_q[place].prev_slot
              : u_route.buffer_q[place].next_slot;
          source = COMP_W'(32'(u_route.buffer_q[place].group) * LANES + index / FLIPS);
          if (u_route.buffer_q[place].valid[index] && slot == watch_slot_i
              && u_route.buffer_q[place].lane[index] == watch_lane
              && u_route.buffer_q[place].entry[index] == watch_entry) begin
            held_value ^= project(column_half ? INTO_PREV[source] : INTO_NEXT[source]);
            held_count += 1'b1;
          end
        end
      end
    end

    // the pick register, from the current wave of each lane on
    if (u_route.pick_valid_q) begin
      if (!ranked(
              u_route.pick_q.offered,
              u_route.pick_q.valid,
              u_route.pick_q.lane,
              u_route.pick_q.port,
              u_route.pick_q.wave,
              u_route.pick_q.waves
          )) begin
        held_ranked = 1'b0;
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (u_route.wave_q[lane] > u_route.pick_q.waves[lane]) pick_waves_ok = 1'b0;
      end
      for (int unsigned index = 0; index < UPDATES; index++) begin
        if (u_route.pick_q.valid[index]
            && u_route.pick_q.wave[index] >= u_route.wave_q[u_route.pick_q.lane[index]]
            && u_route.pick_q.lane[index] == watch_lane
            && u_route.pick_q.update[index].slot == watch_slot_i
            && u_route.pick_q.update[index].entry == watch_entry) begin
          held_value ^= project(u_route.pick_q.update[index].value);
          held_count += 1'b1;
        end
      end
    end else if (u_route.wave_q != '0) begin
      pick_waves_ok = 1'b0;
    end
  end

  // Lemmas on the arriving group: its ranks keep the rule above, and the tally of a
  // direct pick chooses exactly its first wave. Both are combinational, so the proofs of the
  // invariants assume them and the task lemmas proves them.
  logic incoming_ranked;
  logic tally_matches;

  always_comb begin
    incoming_ranked = ranked(
      u_route.incoming.offered,
      u_route.incoming.valid,
      u_route.incoming.lane,
      u_route.incoming.port,
      u_route.incoming.wave,
      u_route.incoming.waves
    );
    tally_matches = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic any;
      logic over;
      any  = 1'b0;
      over = 1'b0;
      for (int unsigned index = 0; index < UPDATES; index++) begin
        if (u_route.incoming.offered[index] && u_route.incoming.lane[index] == LANE_W'(lane)) begin
          any = 1'b1;
          if (u_route.incoming.wave[index] != '0) over = 1'b1;
        end
      end
      if (u_route.direct_any[lane] != any || u_route.direct_over[lane] != over) begin
        tally_matches = 1'b0;
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned index = 0; index < UPDATES; index++) begin
          if (u_route.direct_chosen[lane][port][index] != (u_route.incoming.offered[index]
              && u_route.incoming.lane[index] == LANE_W'(lane)
              && u_route.incoming.wave[index] == '0
              && u_route.incoming.port[index] == PORT_W'(port))) begin
            tally_matches = 1'b0;
          end
        end
      end
    end
  end

  // Lemma on the output ports: the updates that leave for the target in a cycle add up to the
  // flips of the current group whose wave leaves in that cycle, counted the same way
  logic [  LANES-1:0] leave_lane;
  sum_t               leaving_value;
  logic [TALLY_W-1:0] leaving_count;
  sum_t               port_value;
  logic [TALLY_W-1:0] port_count;
  logic               ports_match;

  always_comb begin
    leaving_value = '0;
    leaving_count = '0;
    port_value    = '0;
    port_count    = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      leave_lane[lane] = u_route.ready_q[lane] && (u_route.direct
          || (u_route.pick_valid_q && u_route.wave_q[lane] < u_route.pick_q.waves[lane]));
    end
    for (int unsigned index = 0; index < UPDATES; index++) begin
      if (u_route.direct) begin
        if (u_route.direct_pick.valid[index] && leave_lane[u_route.direct_pick.lane[index]]
            && u_route.direct_pick.wave[index] == '0
            && u_route.direct_pick.lane[index] == watch_lane
            && u_route.direct_pick.update[index].slot == watch_slot_i
            && u_route.direct_pick.update[index].entry == watch_entry) begin
          leaving_value ^= project(u_route.direct_pick.update[index].value);
          leaving_count += 1'b1;
        end
      end else begin
        if (u_route.pick_q.valid[index] && leave_lane[u_route.pick_q.lane[index]]
            && u_route.pick_q.wave[index] == u_route.wave_q[u_route.pick_q.lane[index]]
            && u_route.pick_q.lane[index] == watch_lane
            && u_route.pick_q.update[index].slot == watch_slot_i
            && u_route.pick_q.update[index].entry == watch_entry) begin
          leaving_value ^= project(u_route.pick_q.update[index].value);
          leaving_count += 1'b1;
        end
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_route.upd_d[lane][port].valid && LANE_W'(lane) == watch_lane
            && u_route.upd_d[lane][port].slot == watch_slot_i
            && u_route.upd_d[lane][port].entry == watch_entry) begin
          port_value ^= project(u_route.upd_d[lane][port].value);
          port_count += 1'b1;
        end
      end
    end
    ports_match = port_value == leaving_value && (!COUNTS || port_count == leaving_count);
  end

  logic pick_ranked;

  assign pick_ranked = !u_route.pick_valid_q || ranked(
      u_route.pick_q.offered,
      u_route.pick_q.valid,
      u_route.pick_q.lane,
      u_route.pick_q.port,
      u_route.pick_q.wave,
      u_route.pick_q.waves
  );

  if (LEMMAS == 1) begin : g_arrival_lemmas
    always_comb begin
      incoming_ranked_p : assert (incoming_ranked);
      tally_matches_p : assert (tally_matches);
    end
  end else if (LEMMAS == 2) begin : g_port_lemma
    always_comb begin
      assume (incoming_ranked);
      assume (tally_matches);
      assume (pick_ranked);
      ports_match_p : assert (ports_match);
    end
  end else begin : g_lemmas_used
    always_comb begin
      assume (incoming_ranked);
      assume (tally_matches);
      assume (ports_match);
    end
  end

  // Updates on their way out name legal slots, and the ready that let them go is still in
  // the border's history
  logic out_quiet;
  logic slots_held_legal;
  logic ready_tracked;

  always_comb begin
    out_quiet = 1'b1;
    slots_held_legal = 1'b1;
    ready_tracked = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (u_route.ready_q[lane] != u_store_border.ready_history[lane][0]) ready_tracked = 1'b0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (upd[lane][port].valid) begin
          out_quiet = 1'b0;
          if (upd[lane][port].slot >= SLOT_W'(SLOTS)) slots_held_legal = 1'b0;
          if (!u_store_border.ready_history[lane][1]) ready_tracked = 1'b0;
        end
      end
    end
    for (int unsigned index = 0; index < UPDATES; index++) begin
      if (u_route.pick_valid_q && u_route.pick_q.valid[index]
          && u_route.pick_q.update[index].slot >= SLOT_W'(SLOTS)) begin
        slots_held_legal = 1'b0;
      end
    end
    for (int unsigned place = 0; place < DEPTH; place++) begin
      logic [PTR_W-1:0] offset;
      offset = PTR_W'(place) - u_route.read_q;
      for (int unsigned index = 0; index < UPDATES; index++) begin
        if (32'(offset) < 32'(u_route.level_q) && u_route.buffer_q[place].valid[index]
            && (u_route.buffer_q[place].column_half[index]
                ? u_route.buffer_q[place].prev_slot : u_route.buffer_q[place].next_slot)
                >= SLOT_W'(SLOTS)) begin
          slots_held_legal = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (INVARIANTS && LEMMAS == 0 && !STORE_BORDER && rst_n) begin
      held_sum_p : assert ((owed_sum ^ sent_sum) == held_value);
      if (COUNTS) begin
        held_count_p : assert (owed_tally - sent_tally == held_count);
      end
      pick_waves_p : assert (pick_waves_ok);
      out_quiet_p : assert (out_quiet || u_route.pick_valid_q || u_route.done_q);
    end
    if (INVARIANTS && LEMMAS == 0 && rst_n) begin
      held_ranked_p : assert (held_ranked);
      flight_p :
      assert (32'(in_flight) == 32'(u_route.level_q) + 32'(u_route.pick_valid_q)
                         + 32'(u_route.done_q));
      pointers_p :
      assert (u_route.write_q == u_route.read_q + PTR_W'(u_route.level_q)
                           && 32'(u_route.level_q) <= DEPTH);
    end
    if (INVARIANTS && STORE_BORDER && rst_n) begin
      slots_held_p : assert (slots_held_legal);
      ready_tracked_p : assert (ready_tracked);
    end
  end

  // A settled router that has carried a nonzero delta to the target, a group with flips for
  // the target that arrives behind two buffered groups, two accepted flips of one group for
  // the target, a vetoed flip for the target, and a lane that needs a second wave
  logic second_wave;

  always_comb begin
    second_wave = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (u_route.pick_valid_q && u_route.pick_q.waves[lane] > 1) second_wave = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      carried_c : cover (empty && sent_sum != '0);
      buffered_c : cover (u_route.level_q > 1 && owed != '0);
      two_aimed_c : cover (owed_count >= 2);
      vetoed_c : cover (vetoed_aimed);
      second_wave_c : cover (second_wave);
    end
  end
`else
  settled_a :
  assert property (@(posedge clk) disable iff (!rst_n) settled_ok);

  once_a :
  assert property (@(posedge clk) disable iff (!rst_n) once_ok);

  done_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_ok);

  quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_ok);
`endif

endmodule
