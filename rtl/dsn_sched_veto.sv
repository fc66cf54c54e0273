// Result stage of the decode core. A corrected result is accepted only if none of its flips
// lands in a block that may not change, and none crosses into a component whose nonzero flag
// was clear at the pass start while the crossing veto is on. An accepted result clears its
// own component with the state read at issue and goes on to the router and the flip mapper.
module dsn_sched_veto #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type resp_t = dsn_fec_pkg::bch_resp_t,
    parameter type ctx_t,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    parameter type result_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned COMP_W = $clog2(COMPS),
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned BLOCK_SIZE = CFG.block_size,
    localparam int unsigned FLIPS_PER_COMP = CFG.t
) (
    input logic clk,
    input logic rst_n,
    input resp_t [LANES-1:0] resp_i,
    input ctx_t ctx_i,
    input logic [LANES-1:0][STATE_W-1:0] state_i,
    input logic capture_i,
    input logic [dsn_sched_pkg::SLOTS-1:0][COMPS-1:0] comp_nonzero_i,
    output upd_t [LANES-1:0] own_o,
    output logic [LANES-1:0] fail_o,
    output logic own_done_o,
    output dsn_sched_pkg::slot_t own_slot_o,
    output result_t result_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned FLIPS = FLIPS_PER_COMP;

  if (FLIPS > BCH_T) begin : g_t_check
    $error("dsn_sched_veto needs t flips in a response");
  end

  // Nonzero flags at the pass start
  logic [SLOTS-1:0][COMPS-1:0] captured_q;

  always_ff @(posedge clk) begin
    if (capture_i) begin
      captured_q <= comp_nonzero_i;
    end
  end

  // Responses with their context, straight from the decoder output registers
  resp_t [LANES-1:0]              resp_q;
  ctx_t                           ctx_q;
  logic  [LANES-1:0][STATE_W-1:0] state_q;

  assign resp_q  = resp_i;
  assign ctx_q   = ctx_i;
  assign state_q = state_i;

  // Vetoes
  logic [COMPS-1:0] captured_prev;
  logic [COMPS-1:0] captured_next;
  logic [LANES-1:0] accepted;
  logic [LANES-1:0][FLIPS-1:0] flip_valid;

  // Slot numbers past the last slot never occur and read as zero flags
  assign captured_prev = (ctx_q.prev_slot < slot_t'(SLOTS)) ? captured_q[ctx_q.prev_slot] : '0;
  assign captured_next = (ctx_q.next_slot < slot_t'(SLOTS)) ? captured_q[ctx_q.next_slot] : '0;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic corrected;
      logic veto;
      corrected = resp_q[lane].status == DEC_CORRECTED && resp_q[lane].flip_valid != '0;
      veto = 1'b0;
      for (int unsigned flip = 0; flip < FLIPS; flip++) begin
        logic [COMP_POS_W-1:0] position;
        // verilator lint_off UNUSEDSIGNAL
        // A row position is below the block size, so its top bits are zero.
        logic [COMP_POS_W-1:0] row_position;
        // verilator lint_on UNUSEDSIGNAL
        position = resp_q[lane].flip_position[flip];
        row_position = position - COMP_POS_W'(BLOCK_SIZE);
        if (resp_q[lane].flip_valid[flip]) begin
          if (position < COMP_POS_W'(BLOCK_SIZE)) begin
            if (!ctx_q.col_ok) veto = 1'b1;
            if (ctx_q.veto_prev && !captured_prev[position[COMP_W-1:0]]) veto = 1'b1;
          end else begin
            if (!ctx_q.row_ok) veto = 1'b1;
            if (ctx_q.veto_next && !captured_next[row_position[COMP_W-1:0]]) veto = 1'b1;
          end
        end
      end
      accepted[lane]   = ctx_q.valid && corrected && !veto;
      flip_valid[lane] = accepted[lane] ? resp_q[lane].flip_valid[FLIPS-1:0] : '0;
    end
  end

  // Own clears a cycle later, the group result at once into the router and mapper buffers
  logic [LANES-1:0] own_valid_q;
  logic [LANES-1:0] fail_q;
  logic [LANES-1:0] failed;

  // A decoding failure depends on the state alone, so the component can wait until it changes
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      failed[lane] = ctx_q.valid && resp_q[lane].status inside {DEC_FAIL_LOCATOR, DEC_FAIL_RANGE,
          DEC_FAIL_CHECK};
    end
  end

  logic  [  LANES-1:0][STATE_W-1:0] own_value_q;
  slot_t                            own_slot_q;
  logic  [GROUP_W-1:0]              own_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= '0;
      fail_q      <= '0;
      own_done_o  <= 1'b0;
    end else begin
      own_done_o  <= ctx_q.valid;
      own_valid_q <= accepted;
      fail_q      <= failed;
    end
  end

  always_ff @(posedge clk) begin
    own_slot_q  <= ctx_q.slot;
    own_group_q <= ctx_q.group;
    own_value_q <= state_q;
  end

  assign own_slot_o = own_slot_q;
  assign fail_o     = fail_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      own_o[lane].valid = own_valid_q[lane];
      own_o[lane].slot  = own_slot_q;
      own_o[lane].entry = own_group_q;
      own_o[lane].value = own_value_q[lane];
    end
    result_o            = '0;
    result_o.valid      = ctx_q.valid;
    result_o.slot       = ctx_q.slot;
    result_o.prev_slot  = ctx_q.prev_slot;
    result_o.next_slot  = ctx_q.next_slot;
    result_o.has_prev   = ctx_q.has_prev;
    result_o.has_next   = ctx_q.has_next;
    result_o.tag        = ctx_q.tag;
    result_o.group      = ctx_q.group;
    result_o.accepted   = accepted;
    result_o.flip_valid = flip_valid;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result_o.flip_position[lane] = resp_q[lane].flip_position[FLIPS-1:0];
    end
  end

`ifndef SYNTHESIS
  // State that a set of flips explains
  function automatic logic [STATE_W-1:0] flips_state(logic [FLIPS-1:0] valid,
                                                     logic [FLIPS-1:0][COMP_POS_W-1:0] position);
    logic [dsn_fec_pkg::STATE_W-1:0] state;
    state = '0;
    for (int unsigned flip = 0; flip < FLIPS; flip++) begin
      if (valid[flip]) state ^= position_state(CFG, 32'(position[flip]));
    end
    return state[STATE_W-1:0];
  endfunction

  logic assert_flips_clear;
  logic assert_tags_match;
  always_comb begin
    assert_flips_clear = 1'b1;
    assert_tags_match  = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (accepted[lane] && flips_state(
              resp_q[lane].flip_valid[FLIPS-1:0], resp_q[lane].flip_position[FLIPS-1:0]
          ) != state_q[lane]) begin
        assert_flips_clear = 1'b0;
      end
      if (ctx_q.valid && (!resp_q[lane].valid
          || resp_q[lane].tag != (ctx_q.dec_tag | DEC_TAG_W'(lane)))) begin
        assert_tags_match = 1'b0;
      end
    end
  end

  // Every flip comes from a result that leaves its component zero
  flips_clear_component_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_flips_clear);

  responses_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_tags_match);

  no_stray_response_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_q.valid |-> !resp_q[0].valid);

  // The sequencer issues only sets whose own block is open, and the context pipe only delays
  // its output, so the row side of the block veto never fires. We keep that veto as a safety
  // check. The formal proof of the sequencer shows the same at its output.
  row_side_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_q.valid |-> ctx_q.row_ok);
`endif

endmodule
