// Crossing-update router at the formal size. For one watched target (slot and component) the
// wrapper adds up the crossing deltas of every accepted flip, from its own GF(2^5)
// arithmetic, and the values of every update that the router sends there. Whenever the
// router is empty the two sums must agree, so no flip is lost, duplicated or sent with the
// wrong delta on its way to the store queues.
module dsn_sched_route_props #(
    parameter int unsigned DEPTH = 32,
    // One offered flip at most ever aims at the target
    parameter bit SINGLE = 1'b0,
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
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             result_valid_i,
    input dsn_sched_pkg::slot_t                             result_slot_i,
    input dsn_sched_pkg::slot_t                             result_prev_i,
    input dsn_sched_pkg::slot_t                             result_next_i,
    input logic                                             result_has_prev_i,
    input logic                                             result_has_next_i,
    input logic                 [GROUP_W-1:0]               result_group_i,
    input logic                 [  LANES-1:0][FLIPS-1:0]    offered_i,
    input logic                 [  LANES-1:0][FLIPS-1:0]    accepted_i,
    input logic                 [  LANES-1:0][FLIPS-1:0][POS_W-1:0] position_i,
    input logic                 [  LANES-1:0]               lane_ready_i,
    input dsn_sched_pkg::slot_t                             watch_slot_i,
    input logic                 [ COMP_W-1:0]               watch_comp_i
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
    logic                                      valid;
    slot_t                                     slot;
    slot_t                                     prev_slot;
    slot_t                                     next_slot;
    logic                                      has_prev;
    logic                                      has_next;
    tag_t                                      tag;
    logic [GROUP_W-1:0]                        group;
    logic [LANES-1:0]                          accepted;
    logic [LANES-1:0][FLIPS-1:0]               flip_valid;
    logic [LANES-1:0][FLIPS-1:0][POS_W-1:0]    flip_position;
  } result_t;

  result_t                   result;
  upd_t    [LANES-1:0][PORTS-1:0] upd;
  logic                      done;
  slot_t                     done_prev;
  slot_t                     done_next;
  logic                      done_has_prev;
  logic                      done_has_next;
  logic                      empty;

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

  // What the accepted flips of this cycle send to the target, and how many offered flips
  // aim at it
  state_t                    owed;
  logic                      owed_any;
  logic   [$clog2(LANES*FLIPS+1)-1:0] aimed;

  always_comb begin
    owed     = '0;
    owed_any = 1'b0;
    aimed    = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        logic [COMP_W-1:0] source;
        logic [POS_W-1:0]  position;
        logic              into_prev;
        logic              into_next;
        source = COMP_W'(32'(result_group_i) * LANES + lane);
        position = position_i[lane][flip];
        into_prev = position < POS_W'(BLOCK) && result_has_prev_i
            && result_prev_i == watch_slot_i && position[COMP_W-1:0] == watch_comp_i;
        into_next = position >= POS_W'(BLOCK) && result_has_next_i
            && result_next_i == watch_slot_i && position[COMP_W-1:0] == watch_comp_i;
        if (result_valid_i && offered_i[lane][flip] && (into_prev || into_next)) begin
          aimed += 1'b1;
        end
        if (result_valid_i && accepted_i[lane][flip] && into_prev) begin
          owed ^= INTO_PREV[source];
          owed_any = 1'b1;
        end
        if (result_valid_i && accepted_i[lane][flip] && into_next) begin
          owed ^= INTO_NEXT[source];
          owed_any = 1'b1;
        end
      end
    end
  end

  // What the router sends to the target in this cycle
  logic [LANE_W-1:0]  watch_lane;
  logic [GROUP_W-1:0] watch_entry;
  state_t             sent;

  assign watch_lane  = watch_comp_i[LANE_W-1:0];
  assign watch_entry = watch_comp_i[COMP_W-1:LANE_W];

  logic   [$clog2(LANES*PORTS+1)-1:0] sent_count;

  always_comb begin
    sent = '0;
    sent_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (upd[lane][port].valid && LANE_W'(lane) == watch_lane
            && upd[lane][port].slot == watch_slot_i && upd[lane][port].entry == watch_entry) begin
          sent ^= upd[lane][port].value;
          sent_count += 1'b1;
        end
      end
    end
  end

  // Sums over every earlier cycle, and groups in and out
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2) + 1;

  state_t               owed_sum;
  state_t               sent_sum;
  logic   [COUNT_W-1:0] groups_in;
  logic   [COUNT_W-1:0] groups_out;
  logic   [COUNT_W-1:0] in_flight;
  logic                 aimed_seen;
  logic                 owed_seen;
  logic   [        1:0] sent_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_sum   <= '0;
      sent_sum   <= '0;
      groups_in  <= '0;
      groups_out <= '0;
      aimed_seen <= 1'b0;
      owed_seen  <= 1'b0;
      sent_total <= '0;
    end else begin
      owed_sum   <= owed_sum ^ owed;
      sent_sum   <= sent_sum ^ sent;
      groups_in  <= groups_in + COUNT_W'(result_valid_i);
      groups_out <= groups_out + COUNT_W'(done);
      aimed_seen <= aimed_seen || aimed != '0;
      owed_seen  <= owed_seen || owed_any;
      if (sent_count != '0 && sent_total != 2'd3) begin
        sent_total <= sent_total + 2'(sent_count);
      end
    end
  end

  assign in_flight = groups_in - groups_out;

  logic settled_ok;
  logic done_ok;
  logic quiet_ok;

  assign settled_ok = !empty || owed_sum == sent_sum;
  // The counts wrap, so their difference is checked, which is the groups in flight
  assign done_ok    = 32'(in_flight) <= DEPTH && (!empty || in_flight == '0);

  // With a single flip aimed at the target, it takes exactly one update if it was accepted
  // and none if it was vetoed
  logic once_ok;
  assign once_ok = sent_total <= 2'(owed_seen) && (!empty || sent_total == 2'(owed_seen));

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
  // flips, the neighbours are other slots than the decoded set's own, a decoder gives
  // distinct positions below 2 x BLOCK, and the target is held
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (result_valid_i) begin
      assume (32'(in_flight) < DEPTH);
    end
    assume ((accepted_i & ~offered_i) == '0);
    if (SINGLE) begin
      assume (aimed <= 1 && (!aimed_seen || aimed == '0));
    end
    if (result_has_prev_i) begin
      assume (result_prev_i != result_slot_i);
    end
    if (result_has_next_i) begin
      assume (result_next_i != result_slot_i);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        assume (position_i[lane][flip] < POS_W'(2 * BLOCK));
        for (int unsigned other = 0; other < flip; other++) begin
          if (offered_i[lane][flip] && offered_i[lane][other]) begin
            assume (position_i[lane][flip] != position_i[lane][other]);
          end
        end
      end
    end
  end

  slot_t             held_slot;
  logic [COMP_W-1:0] held_comp;

  always_ff @(posedge clk) begin
    held_slot <= watch_slot_i;
    held_comp <= watch_comp_i;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watch_slot_i == held_slot && watch_comp_i == held_comp);
    end
  end

  always_comb begin
    if (rst_n) begin
      settled_p : assert (settled_ok);
      done_p : assert (done_ok);
      quiet_p : assert (quiet_ok);
      if (SINGLE) begin
        once_p : assert (once_ok);
      end
    end
  end

  // A settled router that has carried a nonzero delta to the target, a direct pick and a
  // buffered group
  always_comb begin
    if (rst_n) begin
      carried_c : cover (empty && sent_sum != '0);
      buffered_c : cover (u_route.level_q > 1 && owed_any);
    end
  end
`else
  settled_a :
  assert property (@(posedge clk) disable iff (!rst_n) settled_ok);

  done_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_ok);

  quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_ok);
`endif

endmodule
