// Result stage of the decode core at the formal size. Every flip that goes on to the router
// and the flip mapper must come from a corrected response that was not vetoed, and every own
// clear must carry exactly the state of the accepted flips of its component, to its own set
// and entry, one cycle later.
module dsn_sched_veto_props #(
    localparam dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned BLOCK = CFG.block_size,
    localparam int unsigned FLIPS = CFG.t,
    localparam int unsigned STATE_BITS = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned POS_W = dsn_fec_pkg::COMP_POS_W
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input dsn_fec_pkg::bch_resp_t [               LANES-1:0]                 resp_i,
    // State of each lane's request, one cycle before its response in this wrapper
    input logic                   [               LANES-1:0][STATE_BITS-1:0] request_state_i,
    input logic                                                              ctx_valid_i,
    input dsn_sched_pkg::slot_t                                              ctx_slot_i,
    input dsn_sched_pkg::slot_t                                              ctx_prev_i,
    input dsn_sched_pkg::slot_t                                              ctx_next_i,
    input logic                   [                     3:0]                 ctx_flags_i,
    input logic                   [             GROUP_W-1:0]                 ctx_group_i,
    input logic                                                              capture_i,
    input logic                   [dsn_sched_pkg::SLOTS-1:0][     COMPS-1:0] comp_nonzero_i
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

  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    slot_t                prev_slot;
    slot_t                next_slot;
    logic                 has_prev;
    logic                 has_next;
    tag_t                 tag;
    logic [GROUP_W-1:0]   group;
    logic                 col_ok;
    logic                 row_ok;
    logic                 veto_prev;
    logic                 veto_next;
    logic [DEC_TAG_W-1:0] dec_tag;
  } ctx_t;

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

  ctx_t                ctx;
  state_t  [LANES-1:0] state;
  upd_t    [LANES-1:0] own;
  result_t             result;

  always_comb begin
    ctx           = '0;
    ctx.valid     = ctx_valid_i;
    ctx.slot      = ctx_slot_i;
    ctx.prev_slot = ctx_prev_i;
    ctx.next_slot = ctx_next_i;
    ctx.has_prev  = 1'b1;
    ctx.has_next  = 1'b1;
    ctx.group     = ctx_group_i;
    ctx.col_ok    = ctx_flags_i[0];
    ctx.row_ok    = ctx_flags_i[1];
    ctx.veto_prev = ctx_flags_i[2];
    ctx.veto_next = ctx_flags_i[3];
  end

  // The scheduler keeps the state of each request beside the decoder, here for one cycle
  always_ff @(posedge clk) begin
    state <= request_state_i;
  end

  dsn_sched_veto #(
      .CFG     (CFG),
      .ctx_t   (ctx_t),
      .upd_t   (upd_t),
      .result_t(result_t)
  ) u_veto (
      .clk           (clk),
      .rst_n         (rst_n),
      .resp_i        (resp_i),
      .ctx_i         (ctx),
      .state_i       (state),
      .capture_i     (capture_i),
      .comp_nonzero_i(comp_nonzero_i),
      .own_o         (own),
      // verilator lint_off PINCONNECTEMPTY
      .fail_o        (),
      .own_done_o    (),
      .own_slot_o    (),
      // verilator lint_on PINCONNECTEMPTY
      .result_o      (result)
  );

  // The decoders' border, with the request one cycle before its response
  for (genvar lane = 0; lane < LANES; lane++) begin : g_decoder
    bch_req_t request;

    always_comb begin
      request                          = '0;
      request.valid                    = 1'b1;
      request.syndrome[STATE_BITS-3:0] = request_state_i[lane][STATE_BITS-3:0];
      request.parity                   = request_state_i[lane][STATE_BITS-1:STATE_BITS-2];
    end

    dsn_border_decoder_sched #(
        .CFG          (CFG),
        .LATENCY      (1),
        .ROLE         (dsn_link_pkg::LINK_RECEIVER),
        .WITH_ORDER   (1'b0),
        .WITH_SHAPE   (1'b1),
        .WITH_EXPLAINS(1'b1)
    ) u_border (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (request),
        .resp (resp_i[lane])
    );
  end

  // State of a single position at this size, from our own GF(2^5) arithmetic with
  // x^5 + x^2 + 1: S1 = alpha^(29 - q), S3 = alpha^(3(29 - q)) below 30, P0 for 0 to 15
  // and 30, P1 otherwise
  function automatic logic [4:0] alpha_power(int unsigned exponent);
    logic [4:0] element;
    element = 5'b00001;
    for (int unsigned step = 0; step < exponent % 31; step++) begin
      element = {element[3:0], 1'b0} ^ (element[4] ? 5'b00101 : 5'b00000);
    end
    return element;
  endfunction

  function automatic state_t [2*BLOCK-1:0] state_table();
    state_t [2*BLOCK-1:0] table_out;
    for (int unsigned position = 0; position < 2 * BLOCK; position++) begin
      table_out[position] = '0;
      if (position <= 29) begin
        table_out[position][4:0] = alpha_power(29 - position);
        table_out[position][9:5] = alpha_power(3 * (29 - position));
      end
      table_out[position][(position<BLOCK||position==30)?10 : 11] = 1'b1;
    end
    return table_out;
  endfunction

  localparam state_t [2*BLOCK-1:0] STATES = state_table();

  // Results of the last cycle, for the own clears
  logic   [  LANES-1:0] last_accepted;
  state_t [  LANES-1:0] last_flips_state;
  slot_t                last_slot;
  logic   [GROUP_W-1:0] last_group;
  state_t [  LANES-1:0] flips_state;
  logic                 first_seen;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      flips_state[lane] = '0;
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        if (result.flip_valid[lane][flip]) begin
          flips_state[lane] ^= STATES[5'(result.flip_position[lane][flip])];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_accepted <= '0;
      first_seen    <= 1'b0;
    end else begin
      last_accepted <= result.accepted;
      first_seen    <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    last_flips_state <= flips_state;
    last_slot        <= ctx.slot;
    last_group       <= ctx.group;
  end

  // Nonzero flags at the pass start, and the vetoes: no flip into a closed block, and while
  // the crossing veto of a side is on, no flip into a component of that side whose flag was
  // clear
  logic [SLOTS-1:0][COMPS-1:0] captured;
  logic [LANES-1:0]            vetoed;

  logic                        captured_once;

  always_ff @(posedge clk) begin
    if (capture_i) begin
      captured <= comp_nonzero_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_once <= 1'b0;
    end else if (capture_i) begin
      captured_once <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      vetoed[lane] = 1'b0;
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        logic [POS_W-1:0] position;
        position = resp_i[lane].flip_position[flip];
        if (resp_i[lane].flip_valid[flip]) begin
          if (position < POS_W'(BLOCK)) begin
            if (!ctx.col_ok) vetoed[lane] = 1'b1;
            if (ctx.veto_prev && (ctx.prev_slot >= SLOT_W'(SLOTS)
                || !captured[ctx.prev_slot][4'(position)])) begin
              vetoed[lane] = 1'b1;
            end
          end else begin
            if (!ctx.row_ok) vetoed[lane] = 1'b1;
            if (ctx.veto_next && (ctx.next_slot >= SLOT_W'(SLOTS)
                || !captured[ctx.next_slot][4'(position - POS_W'(BLOCK))])) begin
              vetoed[lane] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Only corrected responses of a valid context that no veto refuses pass, with their own
  // flips, every such response passes, and a lane is accepted exactly when it passes flips
  logic from_corrected_ok;
  logic own_ok;

  always_comb begin
    from_corrected_ok = 1'b1;
    own_ok = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (result.flip_valid[lane] != '0 && !(ctx.valid && resp_i[lane].valid
          && resp_i[lane].status == DEC_CORRECTED)) begin
        from_corrected_ok = 1'b0;
      end
      if ((result.flip_valid[lane] & ~resp_i[lane].flip_valid[FLIPS-1:0]) != '0) begin
        from_corrected_ok = 1'b0;
      end
      if (result.accepted[lane] != (result.flip_valid[lane] != '0)) from_corrected_ok = 1'b0;
      if (result.accepted[lane] != (ctx.valid && resp_i[lane].status == DEC_CORRECTED
          && resp_i[lane].flip_valid != '0 && !vetoed[lane])) begin
        from_corrected_ok = 1'b0;
      end
      if (result.flip_valid[lane] != '0
          && result.flip_valid[lane] != resp_i[lane].flip_valid[FLIPS-1:0]) begin
        from_corrected_ok = 1'b0;
      end
      if (result.flip_valid[lane] != '0
          && result.flip_position[lane] != resp_i[lane].flip_position[FLIPS-1:0]) begin
        from_corrected_ok = 1'b0;
      end
      if (own[lane].valid != last_accepted[lane]) own_ok = 1'b0;
      if (own[lane].valid && (own[lane].value != last_flips_state[lane]
          || own[lane].slot != last_slot || own[lane].entry != last_group)) begin
        own_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    // The context pipe and the decoders' order bring a response in every lane with each
    // valid context, as responses_aligned_a checks in the core
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (ctx_valid_i) begin
        assume (resp_i[lane].valid);
      end
    end
    // A pass starts with a capture of the flags before its first result
    if (ctx_valid_i) begin
      assume (captured_once);
    end
    if (rst_n) begin
      from_corrected_p : assert (from_corrected_ok);
      if (captured_once) begin
        captured_p : assert (captured == u_veto.captured_q);
      end
      if (first_seen) begin
        own_p : assert (own_ok);
      end
    end
  end

  // An accepted lane and a vetoed corrected lane
  always_comb begin
    if (rst_n) begin
      accepted_c : cover (result.accepted != '0);
      vetoed_c :
      cover (ctx.valid && resp_i[0].valid && resp_i[0].status == DEC_CORRECTED
          && !result.accepted[0]);
    end
  end
`else
  from_corrected_a :
  assert property (@(posedge clk) disable iff (!rst_n) from_corrected_ok);
  own_a :
  assert property (@(posedge clk) disable iff (!rst_n) first_seen |-> own_ok);
`endif

endmodule
