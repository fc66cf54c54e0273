// Component decoder with its consistency, completeness and ordering properties.
// Requests are free, or built from up to t injected error positions when inject_i is set.
// Every request is kept for BCH_LATENCY cycles in a plain shift register, and its response
// is checked against a state computed here from the decoding rule, not from the design's tables.
module dsn_bch_decoder_props #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_DECODE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input dsn_fec_pkg::bch_req_t req_i,
    input logic inject_i,
    input logic [1:0] error_count_i,
    input logic [dsn_fec_pkg::BCH_T-1:0][dsn_fec_pkg::COMP_POS_W-1:0] error_position_i
);

  import dsn_fec_pkg::*;

  localparam int unsigned FIELD_W = CFG.field_degree;
  localparam int unsigned FIELD_ORDER = (1 << FIELD_W) - 1;
  localparam int unsigned T = CFG.t;
  localparam int unsigned SYN_W = syn_width(CFG);
  localparam int unsigned STATE_BITS = state_width(CFG);
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned BCH_LEN = bch_len(CFG);
  localparam int unsigned COMP_LEN = comp_len(CFG);
  localparam int unsigned LATENCY = BCH_LATENCY;
  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  // Reduction polynomials without the leading term (x^10 + x^3 + 1, x^5 + x^2 + 1)
  localparam int unsigned POLY = (FIELD_W == 10) ? 'h009 : 'h005;

  typedef logic [STATE_BITS-1:0] state_t;
  typedef logic [COMP_POS_W-1:0] position_t;

  // Field arithmetic of our own
  function automatic int unsigned times_alpha(int unsigned value);
    int unsigned shifted;
    shifted = (value << 1) & FIELD_ORDER;
    if (value[FIELD_W-1]) begin
      shifted = shifted ^ POLY;
    end
    return shifted;
  endfunction

  // State of the word with only bit p set: S1 in the low bits, then S3, S5, then P0 and P1
  function automatic state_t [COMP_LEN-1:0] build_state_table();
    int unsigned power[FIELD_ORDER];
    state_t [COMP_LEN-1:0] table_value;
    int unsigned exponent;
    power[0] = 1;
    for (int unsigned e = 1; e < FIELD_ORDER; e++) begin
      power[e] = times_alpha(power[e-1]);
    end
    for (int unsigned position = 0; position < COMP_LEN; position++) begin
      table_value[position] = '0;
      if (position < BCH_LEN) begin
        exponent = BCH_LEN - 1 - position;
        for (int unsigned j = 0; j < T; j++) begin
          table_value[position][j*FIELD_W+:FIELD_W] = FIELD_W'(power[((2*j+1)*exponent)%FIELD_ORDER]);
        end
      end
      if (position < BLOCK || position == BCH_LEN) begin
        table_value[position][SYN_W] = 1'b1;
      end else begin
        table_value[position][SYN_W+1] = 1'b1;
      end
    end
    return table_value;
  endfunction

  localparam state_t [COMP_LEN-1:0] STATE_TABLE = build_state_table();

  function automatic state_t state_of(position_t position);
    state_t state;
    state = '0;
    for (int unsigned p = 0; p < COMP_LEN; p++) begin
      if (position == position_t'(p)) begin
        state = STATE_TABLE[p];
      end
    end
    return state;
  endfunction

  // Request to the decoder
  state_t injected_state;
  bch_req_t request;
  bch_resp_t response;

  always_comb begin
    injected_state = '0;
    for (int unsigned i = 0; i < T; i++) begin
      if (error_count_i > 2'(i)) begin
        injected_state ^= state_of(error_position_i[i]);
      end
    end
    request = req_i;
    if (inject_i) begin
      request.syndrome = '0;
      request.syndrome[SYN_W-1:0] = injected_state[SYN_W-1:0];
      request.parity = injected_state[SYN_W+1:SYN_W];
    end
  end

  dsn_bch_decoder #(
      .CFG(CFG)
  ) u_decoder (
      .clk   (clk),
      .rst_n (rst_n),
      .req_i (request),
      .resp_o(response)
  );

  // The border to the scheduler, which this proof drives
  dsn_border_decoder_sched #(
      .CFG          (CFG),
      .ROLE         (dsn_link_pkg::LINK_DRIVER),
      .WITH_ORDER   (CHECK_ORDER),
      .WITH_SHAPE   (CHECK_DECODE),
      .WITH_EXPLAINS(CHECK_DECODE)
  ) u_border (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (request),
      .resp (response)
  );

  // Request history, shifted every cycle
  logic [LATENCY-1:0] history_valid;
  logic [DEC_TAG_W-1:0] history_tag[LATENCY];
  state_t history_state[LATENCY];
  logic [LATENCY-1:0] history_inject;
  logic [1:0] history_count[LATENCY];
  position_t [BCH_T-1:0] history_position[LATENCY];

  always_ff @(posedge clk) begin
    history_valid[0] <= request.valid;
    history_tag[0] <= request.tag;
    history_state[0] <= {request.parity, request.syndrome[SYN_W-1:0]};
    history_inject[0] <= inject_i;
    history_count[0] <= error_count_i;
    history_position[0] <= error_position_i;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      history_valid[stage] <= history_valid[stage-1];
      history_tag[stage] <= history_tag[stage-1];
      history_state[stage] <= history_state[stage-1];
      history_inject[stage] <= history_inject[stage-1];
      history_count[stage] <= history_count[stage-1];
      history_position[stage] <= history_position[stage-1];
    end
  end

  // Cycles out of reset, saturating
  logic [COUNT_W-1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset < COUNT_W'(LATENCY)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // Checks on the response
  logic   settled;
  logic   expect_valid;
  state_t past_state;
  state_t flip_state;
  logic   flips_in_range;
  logic   flips_distinct;
  logic   flip_count_ok;
  logic   status_legal;
  logic   corrected_ok;
  logic   zero_ok;
  logic   refused_ok;
  logic   complete_ok;

  assign settled = since_reset >= COUNT_W'(LATENCY);
  assign expect_valid = settled && history_valid[LATENCY-1];
  assign past_state = history_state[LATENCY-1];

  always_comb begin
    flip_state = '0;
    flips_in_range = 1'b1;
    flips_distinct = 1'b1;
    for (int unsigned slot = 0; slot < BCH_T; slot++) begin
      if (response.flip_valid[slot]) begin
        flip_state ^= state_of(response.flip_position[slot]);
        if (response.flip_position[slot] >= position_t'(COMP_LEN)) begin
          flips_in_range = 1'b0;
        end
        for (int unsigned other = 0; other < slot; other++) begin
          if (response.flip_valid[other]
              && response.flip_position[other] == response.flip_position[slot]) begin
            flips_distinct = 1'b0;
          end
        end
      end
    end
    flip_count_ok = $unsigned($countones(response.flip_valid)) <= T;
    status_legal = response.status inside {DEC_ZERO, DEC_CORRECTED, DEC_FAIL_LOCATOR,
        DEC_FAIL_RANGE, DEC_FAIL_CHECK};
    corrected_ok = response.flip_valid != '0 && flip_state == past_state;
    zero_ok = response.flip_valid == '0 && past_state == '0;
    refused_ok = response.flip_valid == '0;
  end

  // Injected errors come back as exactly the same set of positions
  always_comb begin
    logic found;
    found = 1'b0;
    complete_ok = 1'b1;
    if (history_count[LATENCY-1] == '0) begin
      complete_ok = response.status == DEC_ZERO && response.flip_valid == '0;
    end else begin
      complete_ok = response.status == DEC_CORRECTED &&
          $unsigned($countones(response.flip_valid)) == 32'(history_count[LATENCY-1]);
      for (int unsigned i = 0; i < T; i++) begin
        found = 1'b0;
        for (int unsigned slot = 0; slot < BCH_T; slot++) begin
          if (response.flip_valid[slot]
              && response.flip_position[slot] == history_position[LATENCY-1][i]) begin
            found = 1'b1;
          end
        end
        if (history_count[LATENCY-1] > 2'(i) && !found) begin
          complete_ok = 1'b0;
        end
      end
    end
  end

  // Injected patterns: at most t distinct positions in the component
  logic inject_legal;

  always_comb begin
    inject_legal = 32'(error_count_i) <= T;
    for (int unsigned i = 0; i < T; i++) begin
      if (error_count_i > 2'(i)) begin
        if (error_position_i[i] >= position_t'(COMP_LEN)) begin
          inject_legal = 1'b0;
        end
        for (int unsigned j = 0; j < i; j++) begin
          if (error_position_i[j] == error_position_i[i]) begin
            inject_legal = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  // Immediate forms for the proof, which starts in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (inject_i) begin
      assume (inject_legal);
    end
  end

  always_comb begin
    if (CHECK_ORDER && rst_n) begin
      order_valid_p : assert (response.valid == expect_valid);
      if (response.valid) begin
        order_tag_p : assert (response.tag == history_tag[LATENCY-1]);
      end
    end
  end

  always_comb begin
    if (CHECK_DECODE && rst_n && response.valid) begin
      flip_count_p : assert (flip_count_ok);
      flip_range_p : assert (flips_in_range);
      flip_distinct_p : assert (flips_distinct);
      status_legal_p : assert (status_legal);
      if (response.status == DEC_CORRECTED) begin
        corrected_explains_p : assert (corrected_ok);
      end
      if (response.status == DEC_ZERO) begin
        zero_state_p : assert (zero_ok);
      end
      if (response.status != DEC_CORRECTED && response.status != DEC_ZERO) begin
        refused_no_flips_p : assert (refused_ok);
      end
      if (past_state == '0) begin
        zero_decodes_zero_p : assert (response.status == DEC_ZERO);
      end
      if (history_inject[LATENCY-1]) begin
        complete_p : assert (complete_ok);
      end
    end
  end
`else
  // Concurrent forms for simulation
  default clocking @(posedge clk);
  endclocking

  inject_legal_a :
  assert property (inject_i |-> inject_legal);

  order_latency_a :
  assert property (disable iff (!rst_n) settled && request.valid |-> ##LATENCY response.valid);

  order_no_extra_a :
  assert property (disable iff (!rst_n) response.valid |-> settled && $past(
      request.valid, LATENCY
  ));

  order_tag_a :
  assert property (disable iff (!rst_n) response.valid |-> response.tag == $past(
      request.tag, LATENCY
  ));

  flip_count_a :
  assert property (disable iff (!rst_n) response.valid |-> flip_count_ok);

  flip_range_a :
  assert property (disable iff (!rst_n) response.valid |-> flips_in_range);

  flip_distinct_a :
  assert property (disable iff (!rst_n) response.valid |-> flips_distinct);

  status_legal_a :
  assert property (disable iff (!rst_n) response.valid |-> status_legal);

  corrected_explains_a :
  assert property (disable iff (!rst_n)
      response.valid && response.status == DEC_CORRECTED |-> response.flip_valid != '0
      && flip_state == $past(
      {request.parity, request.syndrome[SYN_W-1:0]}, LATENCY
  ));

  zero_state_a :
  assert property (disable iff (!rst_n)
      response.valid && response.status == DEC_ZERO |-> response.flip_valid == '0
      && $past(
      {request.parity, request.syndrome[SYN_W-1:0]}, LATENCY
  ) == '0);

  refused_no_flips_a :
  assert property (disable iff (!rst_n)
      response.valid && !(response.status inside {DEC_ZERO, DEC_CORRECTED})
      |-> response.flip_valid == '0);

  zero_decodes_zero_a :
  assert property (disable iff (!rst_n)
      settled && request.valid && {request.parity, request.syndrome[SYN_W-1:0]} == '0
      |-> ##LATENCY response.status == DEC_ZERO);

  complete_a :
  assert property (disable iff (!rst_n)
      settled && request.valid && inject_i |-> ##LATENCY complete_ok);
`endif

endmodule
