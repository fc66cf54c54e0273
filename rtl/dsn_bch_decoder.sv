// Bounded-distance decoder of one staircase component, taking a request every cycle.
// A locator front end finds the roots of the error locator from the syndromes in closed form
// with table lookups, so there is no Chien sweep. The back end turns roots into positions,
// refuses roots outside the shortened code, adds the check-bit flips and applies the
// check-bit rule. Every request takes exactly BCH_LATENCY cycles, whatever its outcome.
module dsn_bch_decoder #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type req_t = dsn_fec_pkg::bch_req_t,
    parameter type resp_t = dsn_fec_pkg::bch_resp_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  req_t  req_i,
    output resp_t resp_o
);

  import dsn_fec_pkg::*;
  import dsn_bch_gf_pkg::*;

  localparam int unsigned FIELD_W = CFG.field_degree;
  localparam int unsigned FIELD_ORDER = (1 << FIELD_W) - 1;
  localparam int unsigned T = CFG.t;
  localparam int unsigned SYN_W = syn_width(CFG);
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned BCH_LEN = bch_len(CFG);
  localparam int unsigned LATENCY = BCH_LATENCY;
  localparam int unsigned FRONT_STAGES = 6;
  localparam int unsigned FRONT_OUT_STAGE = FRONT_STAGES;
  localparam int unsigned PARITY_STAGES = FRONT_STAGES + 2;

  // Flip candidates: the roots, then the column and row check bits
  localparam int unsigned ITEMS = T + 2;
  localparam int unsigned COLUMN_CHECK_ITEM = T;
  localparam int unsigned ROW_CHECK_ITEM = T + 1;
  localparam int unsigned COUNT_W = $clog2(ITEMS + 1);
  localparam int unsigned PARITY_COLUMN = 0;
  localparam int unsigned PARITY_ROW = 1;

  localparam logic [COMP_POS_W-1:0] LAST_BCH_POSITION = COMP_POS_W'(BCH_LEN - 1);
  localparam logic [COMP_POS_W-1:0] COLUMN_CHECK_POSITION = COMP_POS_W'(BCH_LEN);
  localparam logic [COMP_POS_W-1:0] ROW_CHECK_POSITION = COMP_POS_W'(BCH_LEN + 1);

  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [T-1:0][FIELD_W-1:0] syndrome_t;
  typedef logic [COMP_POS_W-1:0] position_t;

  // Exponents past the shortened code, and where the column half starts
  localparam field_t LAST_BCH_EXPONENT = field_t'(BCH_LEN - 1);
  localparam field_t COLUMN_MIN_EXPONENT = field_t'(BCH_LEN - BLOCK);

  if (T > BCH_T || SYN_W > BCH_SYN_W || BCH_LEN + 2 > (1 << COMP_POS_W) || BCH_LEN > FIELD_ORDER
      || LATENCY != FRONT_STAGES + 4)
  begin : g_config_check
    $error("dsn_bch_decoder does not fit this configuration");
  end

  // Stage valids, s1 in bit 0
  logic [LATENCY-1:0] stage_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-2:0], req_i.valid};
    end
  end

  // Request capture and side pipelines
  logic [        T-1:0][FIELD_W-1:0] in_syndrome;
  logic [          1:0]              parity_pipe [PARITY_STAGES];
  logic [DEC_TAG_W-1:0]              tag_pipe    [      LATENCY];

  always_ff @(posedge clk) begin
    if (req_i.valid) begin
      in_syndrome    <= syndrome_t'(req_i.syndrome[SYN_W-1:0]);
      parity_pipe[0] <= req_i.parity;
      tag_pipe[0]    <= req_i.tag;
    end
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      if (stage_valid[stage-1]) begin
        tag_pipe[stage] <= tag_pipe[stage-1];
      end
    end
    for (int unsigned stage = 1; stage < PARITY_STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        parity_pipe[stage] <= parity_pipe[stage-1];
      end
    end
  end

  // Locator roots, s2 to s7
  logic                      front_ok;
  logic [T-1:0][FIELD_W-1:0] front_root;

  if (T == 3) begin : g_t3
    dsn_bch_locator_t3 #(
        .CFG(CFG)
    ) u_locator (
        .clk          (clk),
        .stage_valid_i(stage_valid[FRONT_STAGES-1:0]),
        .syndrome_i   (in_syndrome),
        .locator_ok_o (front_ok),
        .root_o       (front_root)
    );
  end else if (T == 2) begin : g_t2
    dsn_bch_locator_t2 #(
        .CFG(CFG)
    ) u_locator (
        .clk          (clk),
        .stage_valid_i(stage_valid[FRONT_STAGES-1:0]),
        .syndrome_i   (in_syndrome),
        .locator_ok_o (front_ok),
        .root_o       (front_root)
    );
  end else begin : g_t_unsupported
    $error("dsn_bch_decoder has locators for t = 2 and t = 3 only");
  end

  // Stage G: root exponents
  field_t [T-1:0] exp_exponent;
  logic   [T-1:0] exp_present;
  logic           exp_ok;

  always_ff @(posedge clk) begin
    if (stage_valid[FRONT_OUT_STAGE]) begin
      exp_ok <= front_ok;
      for (int unsigned i = 0; i < T; i++) begin
        exp_exponent[i] <= field_t'(gf_log(FIELD_W, gf_t'(front_root[i])));
        exp_present[i]  <= (front_root[i] != '0);
      end
    end
  end

  // Stage H: positions, range and check-bit rule
  position_t [ITEMS-1:0] check_position;
  logic [ITEMS-1:0] check_present;
  logic [T-1:0] check_out_of_range;
  logic [T-1:0] check_column;
  logic [T-1:0] check_row;
  logic check_residual_column;
  logic check_residual_row;
  logic [COUNT_W-1:0] check_count;
  logic [1:0] check_parity;

  assign check_parity = parity_pipe[PARITY_STAGES-1];

  always_comb begin
    for (int unsigned i = 0; i < T; i++) begin
      check_position[i]     = LAST_BCH_POSITION - position_t'(exp_exponent[i]);
      check_out_of_range[i] = exp_present[i] && (exp_exponent[i] > LAST_BCH_EXPONENT);
      check_column[i]       = exp_present[i] && (exp_exponent[i] >= COLUMN_MIN_EXPONENT);
      check_row[i]          = exp_present[i] && (exp_exponent[i] < COLUMN_MIN_EXPONENT);
    end
    check_residual_column = check_parity[PARITY_COLUMN] ^ (^check_column);
    check_residual_row = check_parity[PARITY_ROW] ^ (^check_row);
    check_position[COLUMN_CHECK_ITEM] = COLUMN_CHECK_POSITION;
    check_position[ROW_CHECK_ITEM] = ROW_CHECK_POSITION;
    check_present = {check_residual_row, check_residual_column, exp_present};
    check_count = '0;
    for (int unsigned j = 0; j < ITEMS; j++) begin
      check_count += COUNT_W'(check_present[j]);
    end
  end

  position_t [ITEMS-1:0] sel_position;
  logic [ITEMS-1:0] sel_present;
  logic [COUNT_W-1:0] sel_count;
  logic sel_ok;
  logic sel_range_fail;
  logic sel_check_fail;

  always_ff @(posedge clk) begin
    if (stage_valid[FRONT_OUT_STAGE+1]) begin
      sel_position   <= check_position;
      sel_present    <= check_present;
      sel_count      <= check_count;
      sel_ok         <= exp_ok;
      sel_range_fail <= |check_out_of_range;
      sel_check_fail <= (check_count > COUNT_W'(T));
    end
  end

  // Stage I: pack flips into the low slots, status
  logic [COUNT_W-1:0] pack_rank[ITEMS];
  logic pack_accept;
  logic [BCH_T-1:0] pack_flip_valid;
  position_t [BCH_T-1:0] pack_flip_position;
  dec_status_e pack_status;

  always_comb begin
    pack_rank[0] = '0;
    for (int unsigned j = 1; j < ITEMS; j++) begin
      pack_rank[j] = pack_rank[j-1] + COUNT_W'(sel_present[j-1]);
    end
    pack_accept = sel_ok && !sel_range_fail && !sel_check_fail;
    for (int unsigned slot = 0; slot < BCH_T; slot++) begin
      pack_flip_valid[slot]    = 1'b0;
      pack_flip_position[slot] = '0;
      for (int unsigned j = 0; j < ITEMS; j++) begin
        if (pack_accept && sel_present[j] && pack_rank[j] == COUNT_W'(slot)) begin
          pack_flip_valid[slot]    = 1'b1;
          pack_flip_position[slot] = pack_flip_position[slot] | sel_position[j];
        end
      end
    end
    if (!sel_ok) begin
      pack_status = DEC_FAIL_LOCATOR;
    end else if (sel_range_fail) begin
      pack_status = DEC_FAIL_RANGE;
    end else if (sel_check_fail) begin
      pack_status = DEC_FAIL_CHECK;
    end else if (sel_count == '0) begin
      pack_status = DEC_ZERO;
    end else begin
      pack_status = DEC_CORRECTED;
    end
  end

  dec_status_e out_status;
  logic [BCH_T-1:0] out_flip_valid;
  position_t [BCH_T-1:0] out_flip_position;

  always_ff @(posedge clk) begin
    if (stage_valid[FRONT_OUT_STAGE+2]) begin
      out_status        <= pack_status;
      out_flip_valid    <= pack_flip_valid;
      out_flip_position <= pack_flip_position;
    end
  end

  always_comb begin
    resp_o               = '0;
    resp_o.valid         = stage_valid[LATENCY-1];
    resp_o.tag           = tag_pipe[LATENCY-1];
    resp_o.status        = out_status;
    resp_o.flip_valid    = out_flip_valid;
    resp_o.flip_position = out_flip_position;
  end

`ifndef SYNTHESIS
  // Component state that a set of flips explains
  function automatic logic [SYN_W+1:0] flip_state(logic [BCH_T-1:0] valid,
                                                  position_t [BCH_T-1:0] position);
    logic [T-1:0][FIELD_W-1:0] syndrome;
    logic [1:0] parity;
    int unsigned exponent;
    syndrome = '0;
    parity   = '0;
    for (int unsigned slot = 0; slot < BCH_T; slot++) begin
      if (valid[slot]) begin
        if (position[slot] < COMP_POS_W'(BCH_LEN)) begin
          exponent = BCH_LEN - 1 - 32'(position[slot]);
          for (int unsigned j = 0; j < T; j++) begin
            syndrome[j] ^= field_t
                '(gf_antilog(FIELD_W, gf_t'(((j * 32'd2 + 32'd1) * exponent) % FIELD_ORDER)));
          end
        end
        if (position[slot] < COMP_POS_W'(BLOCK) || position[slot] == COLUMN_CHECK_POSITION) begin
          parity[PARITY_COLUMN] ^= 1'b1;
        end else begin
          parity[PARITY_ROW] ^= 1'b1;
        end
      end
    end
    return {syndrome, parity};
  endfunction

  function automatic logic flips_distinct_in_range(logic [BCH_T-1:0] valid,
                                                   position_t [BCH_T-1:0] position);
    for (int unsigned slot = 0; slot < BCH_T; slot++) begin
      if (valid[slot] && position[slot] > ROW_CHECK_POSITION) begin
        return 1'b0;
      end
      for (int unsigned other = 0; other < slot; other++) begin
        if (valid[slot] && valid[other] && position[slot] == position[other]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Request of BCH_LATENCY cycles ago
  logic [DEC_TAG_W-1:0] assert_tag_history[LATENCY];
  logic [SYN_W+1:0] assert_state_history[LATENCY];
  logic [SYN_W+1:0] assert_past_state;
  logic [SYN_W+1:0] assert_flip_state;
  logic assert_flips_distinct;
  logic assert_zero_ok;
  logic assert_explained;
  logic assert_refused;

  logic [LATENCY-1:0] assert_valid_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_valid_history <= '0;
    end else begin
      assert_valid_history <= {assert_valid_history[LATENCY-2:0], req_i.valid};
    end
  end

  always_ff @(posedge clk) begin
    assert_tag_history[0]   <= req_i.tag;
    assert_state_history[0] <= {req_i.syndrome[SYN_W-1:0], req_i.parity};
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      assert_tag_history[stage]   <= assert_tag_history[stage-1];
      assert_state_history[stage] <= assert_state_history[stage-1];
    end
  end

  assign assert_past_state = assert_state_history[LATENCY-1];
  assign assert_flip_state = flip_state(resp_o.flip_valid, resp_o.flip_position);
  assign assert_flips_distinct = flips_distinct_in_range(resp_o.flip_valid, resp_o.flip_position);
  assign assert_zero_ok = resp_o.flip_valid == '0 && assert_past_state == '0;
  assign assert_explained = resp_o.flip_valid != '0 && assert_flip_state == assert_past_state;
  assign assert_refused = !(resp_o.status inside {DEC_ZERO, DEC_CORRECTED});

  // The checks sample rst_n synchronously through disable iff, which is intended.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking

  // A response comes exactly LATENCY cycles after each request and at no other time.
  // The history is cleared by reset itself, because the gated clock may not tick while
  // reset is low and a sequence started before reset would otherwise outlive it.
  latency_a :
  assert property (disable iff (!rst_n) resp_o.valid == assert_valid_history[LATENCY-1]);

  tag_a :
  assert property (disable iff (!rst_n)
      resp_o.valid |-> resp_o.tag == assert_tag_history[LATENCY-1]);

  flip_count_a :
  assert property (disable iff (!rst_n) resp_o.valid |-> $unsigned(
      $countones(resp_o.flip_valid)
  ) <= T);

  flips_packed_a :
  assert property (disable iff (!rst_n)
      resp_o.valid |-> (resp_o.flip_valid & (resp_o.flip_valid + BCH_T'(1'b1))) == '0);

  flip_positions_a :
  assert property (disable iff (!rst_n) resp_o.valid |-> assert_flips_distinct);

  refused_no_flips_a :
  assert property (disable iff (!rst_n) resp_o.valid && assert_refused |-> resp_o.flip_valid == '0);

  zero_state_a :
  assert property (disable iff (!rst_n)
      resp_o.valid && resp_o.status == DEC_ZERO |-> assert_zero_ok);

  flips_explain_state_a :
  assert property (disable iff (!rst_n)
      resp_o.valid && resp_o.status == DEC_CORRECTED |-> assert_explained);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
