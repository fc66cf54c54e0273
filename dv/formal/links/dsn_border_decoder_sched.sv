// Component decoder to window scheduler: the shape of a response and what its flips explain
module dsn_border_decoder_sched
  import dsn_fec_pkg::*;
  import dsn_link_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type req_t = dsn_fec_pkg::bch_req_t,
    parameter type resp_t = dsn_fec_pkg::bch_resp_t,
    // Cycles from a request to its response
    parameter int unsigned LATENCY = BCH_LATENCY,
    parameter int unsigned ROLE = LINK_SIM,
    // Groups of properties that a proof may leave out: the order of responses, their shape,
    // and what the flips of a response explain
    parameter bit WITH_ORDER = 1'b1,
    parameter bit WITH_SHAPE = 1'b1,
    parameter bit WITH_EXPLAINS = 1'b1,
    localparam int unsigned SYN_W = syn_width(CFG),
    localparam int unsigned STATE_BITS = state_width(CFG)
) (
    input logic  clk,
    // The concurrent forms sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    // Only the valid bit, the tag and the state of a request matter here
    // verilator lint_off UNUSEDSIGNAL
    input req_t  req,
    // verilator lint_on UNUSEDSIGNAL
    input resp_t resp
);

  `include "dsn_link_defs.svh"

  localparam bit FORWARD = forward_checked(ROLE);
  localparam int unsigned FIELD_W = CFG.field_degree;
  localparam int unsigned FIELD_ORDER = (1 << FIELD_W) - 1;
  localparam int unsigned POLY = (FIELD_W == 10) ? 'h009 : 'h005;
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned BCH_LEN = bch_len(CFG);
  localparam int unsigned COMP_LEN = comp_len(CFG);
  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  typedef logic [STATE_BITS-1:0] state_t;
  typedef logic [COMP_POS_W-1:0] position_t;

  // State of the component with only position p set, from our own field arithmetic: S1, S3
  // and so on from bit 0 up, then P0 (positions below the block size and the first check
  // bit) and P1
  function automatic state_t [COMP_LEN-1:0] build_state_table();
    int unsigned power[FIELD_ORDER];
    state_t [COMP_LEN-1:0] table_value;
    power[0] = 1;
    for (int unsigned e = 1; e < FIELD_ORDER; e++) begin
      power[e] = ((power[e-1] << 1) & FIELD_ORDER) ^ (power[e-1][FIELD_W-1] ? POLY : 0);
    end
    for (int unsigned position = 0; position < COMP_LEN; position++) begin
      table_value[position] = '0;
      if (position < BCH_LEN) begin
        for (int unsigned j = 0; j < CFG.t; j++) begin
          table_value[position][j*FIELD_W+:FIELD_W] =
              FIELD_W'(power[((2 * j + 1) * (BCH_LEN - 1 - position)) % FIELD_ORDER]);
        end
      end
      table_value[position][(position<BLOCK||position==BCH_LEN)?SYN_W : SYN_W+1] = 1'b1;
    end
    return table_value;
  endfunction

  localparam state_t [COMP_LEN-1:0] STATE_TABLE = build_state_table();

  // Requests of the last LATENCY cycles
  logic   [  LATENCY-1:0] past_valid;
  logic   [DEC_TAG_W-1:0] past_tag    [LATENCY];
  state_t                 past_state  [LATENCY];
  logic   [  COUNT_W-1:0] since_reset;

  always_ff @(posedge clk) begin
    past_valid[0] <= req.valid;
    past_tag[0]   <= req.tag;
    past_state[0] <= {req.parity, req.syndrome[SYN_W-1:0]};
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      past_valid[stage] <= past_valid[stage-1];
      past_tag[stage]   <= past_tag[stage-1];
      past_state[stage] <= past_state[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset < COUNT_W'(LATENCY)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // Response checks
  logic   expected;
  state_t request_state;
  state_t flip_state;
  logic   shape_ok;
  logic   explains_ok;

  assign expected      = since_reset >= COUNT_W'(LATENCY) && past_valid[LATENCY-1];
  assign request_state = past_state[LATENCY-1];

  always_comb begin
    flip_state = '0;
    shape_ok = $unsigned($countones(resp.flip_valid[CFG.t-1:0])) == $countones(resp.flip_valid) &&
        resp.status inside {DEC_ZERO, DEC_CORRECTED, DEC_FAIL_LOCATOR, DEC_FAIL_RANGE,
                            DEC_FAIL_CHECK};
    for (int unsigned flip = 0; flip < BCH_T; flip++) begin
      if (resp.flip_valid[flip]) begin
        if (resp.flip_position[flip] >= position_t'(COMP_LEN)) begin
          shape_ok = 1'b0;
        end else begin
          flip_state ^= STATE_TABLE[resp.flip_position[flip]];
        end
        for (int unsigned other = 0; other < flip; other++) begin
          if (resp.flip_valid[other] && resp.flip_position[other] == resp.flip_position[flip]) begin
            shape_ok = 1'b0;
          end
        end
      end
    end
    if (resp.status != DEC_CORRECTED && resp.flip_valid != '0) shape_ok = 1'b0;

    // A corrected result leaves its component zero, and a zero result came from zero
    explains_ok = 1'b1;
    if (resp.status == DEC_CORRECTED) begin
      explains_ok = resp.flip_valid != '0 && flip_state == request_state;
    end
    if (resp.status == DEC_ZERO) begin
      explains_ok = request_state == '0;
    end
  end

  if (WITH_ORDER) begin : g_order
    `DSN_BORDER_PROP(order_valid, FORWARD, resp.valid == expected)
    `DSN_BORDER_PROP(order_tag, FORWARD, !resp.valid || resp.tag == past_tag[LATENCY-1])
  end

  if (WITH_SHAPE) begin : g_shape
    `DSN_BORDER_PROP(shape, FORWARD, !resp.valid || shape_ok)
  end

  if (WITH_EXPLAINS) begin : g_explains
    `DSN_BORDER_PROP(explains, FORWARD, !resp.valid || explains_ok)
  end

endmodule
