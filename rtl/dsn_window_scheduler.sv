// Window scheduler of the staircase decode core. It tracks periods and blocks, runs the decode
// sequence of each period over the syndrome store and the 16 component decoders, applies the
// vetoes to the results, routes crossing updates back into the store and data flips out to
// the window memory, and raises the row flags of every block once its set is final.
module dsn_window_scheduler #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned OUTSTANDING = 8,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type col_load_t = dsn_fec_pkg::col_load_t,
    parameter type blk_event_t = dsn_fec_pkg::blk_event_t,
    parameter type blk_flags_t = dsn_fec_pkg::blk_flags_t,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    parameter type req_t = dsn_fec_pkg::bch_req_t,
    parameter type resp_t = dsn_fec_pkg::bch_resp_t,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned SYN_W = dsn_fec_pkg::syn_width(CFG),
    localparam int unsigned FLIPS_PER_COMP = CFG.t,
    localparam int unsigned GROUP_FLIPS = LANES * FLIPS_PER_COMP,
    localparam int unsigned BLOCK_W = $clog2(dsn_fec_pkg::mf_blocks(CFG)),
    localparam int unsigned SIGMA_W = $clog2(dsn_fec_pkg::frame_slots(CFG)),
    localparam int unsigned FRAME_INDEX_W = $clog2(CFG.mf_frames),
    localparam int unsigned FRAME_BASES = dsn_fec_pkg::frame_bases(CFG),
    localparam int unsigned WIN_ADDR_W = $clog2(dsn_fec_pkg::win_words(CFG)),
    localparam int unsigned LATENCY_W = dsn_fec_pkg::latency_width(CFG),
    localparam int unsigned T_SCHED = dsn_fec_pkg::t_sched(CFG)
) (
    input logic clk,
    input logic rst_n,
    // Only the framing fields of the word and the tag of the column load are read here.
    // verilator lint_off UNUSEDSIGNAL
    input rx_word_t word_i,
    input blk_event_t complete_i,
    input col_load_t col_load_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LATENCY_W-1:0] latency_i,
    input logic [3:0] passes_i,
    input logic [3:0] veto_passes_i,
    // store
    output dsn_sched_pkg::slot_t [dsn_sched_pkg::TAGS-1:0] tag_slot_o,
    output logic [dsn_sched_pkg::TAGS-1:0] tag_mapped_o,
    output logic col_valid_o,
    output dsn_sched_pkg::slot_t col_slot_o,
    output logic clear_valid_o,
    output dsn_sched_pkg::slot_t clear_slot_o,
    output upd_t [LANES-1:0] own_o,
    output logic [LANES-1:0] fail_o,
    output upd_t [LANES-1:0][dsn_sched_pkg::UPD_PORTS-1:0] upd_o,
    output dsn_sched_pkg::slot_t arriving_slot_o,
    input logic [LANES-1:0] lane_ready_i,
    output dsn_sched_pkg::slot_t read_slot_o,
    output logic [GROUP_W-1:0] read_entry_o,
    input logic [LANES-1:0][STATE_W-1:0] read_state_i,
    input logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] group_nonzero_i,
    input logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] group_active_i,
    input logic [dsn_sched_pkg::SLOTS-1:0][COMPS-1:0] comp_nonzero_i,
    input logic [dsn_sched_pkg::SLOTS-1:0] slot_busy_i,
    input logic queues_empty_i,
    // decoders
    output req_t [LANES-1:0] req_o,
    input resp_t [LANES-1:0] resp_i,
    output logic dec_enable_o,
    // window memory
    output flip_t [GROUP_FLIPS-1:0] flip_o,
    output logic flip_valid_o,
    input logic flip_ready_i,
    input logic flips_idle_i,
    // flags and events
    output blk_flags_t flags_o,
    output logic [9:0] uncorr_rows_o,
    output logic overrun_o,
    output logic period_start_o,
    // decoded block results for the aligner
    output logic result_valid_o,
    output logic result_failed_o,
    output logic block_decoded_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  // Decoded group as the result stage passes it on
  typedef struct packed {
    logic                                                 valid;
    slot_t                                                slot;           // set j
    slot_t                                                prev_slot;      // set j-1
    slot_t                                                next_slot;      // set j+1
    logic                                                 has_prev;
    logic                                                 has_next;
    tag_t                                                 tag;            // block j
    logic [GROUP_W-1:0]                                   group;
    logic [LANES-1:0]                                     accepted;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0]                 flip_valid;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0][COMP_POS_W-1:0] flip_position;
  } group_result_t;

  // Issue context that travels beside the decoders
  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    slot_t                prev_slot;
    slot_t                next_slot;
    logic                 has_prev;
    logic                 has_next;
    tag_t                 tag;
    logic [GROUP_W-1:0]   group;
    logic                 col_ok;     // flips may land in block j-1
    logic                 row_ok;     // flips may land in block j
    logic                 veto_prev;  // crossing veto into set j-1
    logic                 veto_next;  // crossing veto into set j+1
    logic [DEC_TAG_W-1:0] dec_tag;
  } issue_ctx_t;

  // Input registers. The period logic takes the framing fields of the word and the tag of a
  // column load a cycle late, so every period and block time here runs one cycle behind the
  // aligner and the arrival unit. The data and the column states are not taken.
  rx_word_t   word_q;
  blk_event_t col_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q      <= '0;
      col_event_q <= '0;
    end else begin
      word_q            <= word_i;
      word_q.data       <= '0;
      col_event_q.valid <= col_load_i.valid;
      col_event_q.block <= col_load_i.block;
    end
  end

  // Periods and blocks
  cycle_t                                      cycle;
  logic                                        period_start;
  cycle_t                                      period_cycle;
  tag_t                                        newest_tag;
  logic                                        flush;
  logic   [       TAGS-1:0]                    rec_valid;
  logic   [       TAGS-1:0][      BLOCK_W-1:0] rec_block;
  logic   [       TAGS-1:0]                    rec_protected;
  logic   [       TAGS-1:0]                    rec_sound;
  logic   [       TAGS-1:0]                    rec_chain;
  logic   [       TAGS-1:0]                    rec_frozen;
  logic   [       TAGS-1:0]                    rec_complete;
  cycle_t [       TAGS-1:0]                    rec_complete_cycle;
  logic   [       TAGS-1:0]                    rec_loaded;
  logic   [       TAGS-1:0][FRAME_INDEX_W-1:0] rec_frame;
  logic   [       TAGS-1:0][      SIGMA_W-1:0] rec_sigma;
  logic   [FRAME_BASES-1:0][   WIN_ADDR_W-1:0] frame_base;
  logic                                        flag_valid;
  tag_t                                        flag_tag;
  slot_t                                       flag_slot;
  logic                                        flag_mapped;
  logic                                        flag_decoded;
  logic   [    BLOCK_W-1:0]                    flag_block;
  logic                                        flag_chain;
  logic                                        flag_stopped;
  logic                                        flag_full;
  logic                                        flag_revoke;
  logic                                        newest_live;
  tag_t                                        newest_live_tag;

  dsn_sched_period #(
      .CFG(CFG),
      .rx_word_t(rx_word_t),
      .col_load_t(blk_event_t),
      .blk_event_t(blk_event_t)
  ) u_period (
      .clk(clk),
      .rst_n(rst_n),
      .word_i(word_q),
      .complete_i(complete_i),
      .col_load_i(col_event_q),
      .latency_i(latency_i),
      .newest_live_i(newest_live),
      .newest_live_tag_i(newest_live_tag),
      .cycle_o(cycle),
      .period_start_o(period_start),
      .period_cycle_o(period_cycle),
      .newest_tag_o(newest_tag),
      .flush_o(flush),
      .rec_valid_o(rec_valid),
      .rec_block_o(rec_block),
      .rec_protected_o(rec_protected),
      .rec_sound_o(rec_sound),
      .rec_chain_o(rec_chain),
      .rec_frozen_o(rec_frozen),
      .rec_complete_o(rec_complete),
      .rec_complete_cycle_o(rec_complete_cycle),
      .rec_loaded_o(rec_loaded),
      .rec_frame_o(rec_frame),
      .rec_sigma_o(rec_sigma),
      .tag_slot_o(tag_slot_o),
      .tag_mapped_o(tag_mapped_o),
      .arriving_slot_o(arriving_slot_o),
      .clear_valid_o(clear_valid_o),
      .clear_slot_o(clear_slot_o),
      .col_valid_o(col_valid_o),
      .col_slot_o(col_slot_o),
      .frame_base_o(frame_base),
      .flag_valid_o(flag_valid),
      .flag_tag_o(flag_tag),
      .flag_slot_o(flag_slot),
      .flag_mapped_o(flag_mapped),
      .flag_decoded_o(flag_decoded),
      .flag_block_o(flag_block),
      .flag_chain_o(flag_chain),
      .flag_stopped_o(flag_stopped),
      .flag_full_o(flag_full),
      .flag_revoke_o(flag_revoke)
  );

  // Sequencer
  issue_ctx_t issue;
  logic       capture;
  logic       own_done;
  slot_t      own_slot;
  logic       route_done;
  slot_t      route_prev;
  slot_t      route_next;
  logic       route_has_prev;
  logic       route_has_next;
  logic       flip_done;
  logic       seq_active;
  logic       seq_idle;

  dsn_sched_issue #(
      .CFG(CFG),
      .OUTSTANDING(OUTSTANDING),
      .ctx_t(issue_ctx_t)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .cycle_i(cycle),
      .period_start_i(period_start),
      .period_cycle_i(period_cycle),
      .newest_tag_i(newest_tag),
      .flush_i(flush),
      .passes_i(passes_i),
      .veto_passes_i(veto_passes_i),
      .rec_valid_i(rec_valid),
      .rec_block_i(rec_block),
      .rec_protected_i(rec_protected),
      .rec_sound_i(rec_sound),
      .rec_chain_i(rec_chain),
      .rec_frozen_i(rec_frozen),
      .rec_complete_i(rec_complete),
      .rec_complete_cycle_i(rec_complete_cycle),
      .rec_loaded_i(rec_loaded),
      .tag_slot_i(tag_slot_o),
      .tag_mapped_i(tag_mapped_o),
      .group_nonzero_i(group_nonzero_i),
      .group_active_i(group_active_i),
      .slot_busy_i(slot_busy_i),
      .own_done_i(own_done),
      .own_slot_i(own_slot),
      .route_done_i(route_done),
      .route_prev_i(route_prev),
      .route_next_i(route_next),
      .route_has_prev_i(route_has_prev),
      .route_has_next_i(route_has_next),
      .flip_done_i(flip_done),
      .issue_o(issue),
      .capture_o(capture),
      .overrun_o(overrun_o),
      .newest_live_o(newest_live),
      .newest_live_tag_o(newest_live_tag),
      .active_o(seq_active),
      .idle_o(seq_idle)
  );

  assign read_slot_o    = issue.slot;
  assign read_entry_o   = issue.group;

  // Period starts for the monitor, straight from the period logic's register
  assign period_start_o = period_start;

  // Requests in the issue cycle, the decoders capture the store read
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      req_o[lane]                     = '0;
      req_o[lane].valid               = issue.valid;
      req_o[lane].tag                 = issue.dec_tag | DEC_TAG_W'(lane);
      req_o[lane].syndrome[SYN_W-1:0] = read_state_i[lane][SYN_W-1:0];
      req_o[lane].parity              = read_state_i[lane][STATE_W-1:SYN_W];
    end
  end

  // Context beside the decoders
  issue_ctx_t [BCH_LATENCY-1:0]                         ctx_pipe_q;
  logic       [BCH_LATENCY-1:0][LANES-1:0][STATE_W-1:0] state_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pipe_q <= '0;
    end else begin
      ctx_pipe_q[0] <= issue;
      for (int unsigned stage = 1; stage < BCH_LATENCY; stage++) begin
        ctx_pipe_q[stage] <= ctx_pipe_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    state_pipe_q[0] <= read_state_i;
    for (int unsigned stage = 1; stage < BCH_LATENCY; stage++) begin
      state_pipe_q[stage] <= state_pipe_q[stage-1];
    end
  end

  // Decoder clocks run from a request until its response has left the last stage
  logic [BCH_LATENCY-1:0] enable_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_history_q <= '0;
    end else begin
      enable_history_q <= {enable_history_q[BCH_LATENCY-2:0], issue.valid};
    end
  end

  assign dec_enable_o = issue.valid || (enable_history_q != '0);

  // Vetoes and own clears
  group_result_t result;

  dsn_sched_veto #(
      .CFG(CFG),
      .resp_t(resp_t),
      .ctx_t(issue_ctx_t),
      .upd_t(upd_t),
      .result_t(group_result_t)
  ) u_veto (
      .clk(clk),
      .rst_n(rst_n),
      .resp_i(resp_i),
      .ctx_i(ctx_pipe_q[BCH_LATENCY-1]),
      .state_i(state_pipe_q[BCH_LATENCY-1]),
      .capture_i(capture),
      .comp_nonzero_i(comp_nonzero_i),
      .own_o(own_o),
      .fail_o(fail_o),
      .own_done_o(own_done),
      .own_slot_o(own_slot),
      .result_o(result)
  );

  // Crossing updates. The router ranks the flips that the decoders offer, ahead of the
  // vetoes. The ready net is forceable so that the core testbench can hold lanes back.
  logic [LANES-1:0][FLIPS_PER_COMP-1:0] offered;
  logic [LANES-1:0]                     lane_ready  /*verilator forceable*/;
  logic                                 route_empty;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offered[lane] = (resp_i[lane].status == DEC_CORRECTED)
          ? resp_i[lane].flip_valid[FLIPS_PER_COMP-1:0] : '0;
    end
  end

  assign lane_ready = lane_ready_i;

  dsn_sched_route #(
      .CFG(CFG),
      .DEPTH(OUTSTANDING),
      .upd_t(upd_t),
      .result_t(group_result_t)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .result_i(result),
      .offered_i(offered),
      .upd_o(upd_o),
      .lane_ready_i(lane_ready),
      .done_o(route_done),
      .done_prev_o(route_prev),
      .done_next_o(route_next),
      .done_has_prev_o(route_has_prev),
      .done_has_next_o(route_has_next),
      .empty_o(route_empty)
  );

  // Data flips
  logic addr_empty;

  dsn_sched_addr #(
      .CFG(CFG),
      .DEPTH(OUTSTANDING),
      .flip_t(flip_t),
      .result_t(group_result_t)
  ) u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .result_i(result),
      .rec_frame_i(rec_frame),
      .rec_sigma_i(rec_sigma),
      .frame_base_i(frame_base),
      .flip_o(flip_o),
      .flip_valid_o(flip_valid_o),
      .flip_ready_i(flip_ready_i),
      .done_o(flip_done),
      .empty_o(addr_empty)
  );

  // Row flags
  dsn_sched_flags #(
      .CFG(CFG),
      .blk_flags_t(blk_flags_t)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .request_i(flag_valid),
      .tag_i(flag_tag),
      .block_i(flag_block),
      .slot_i(flag_slot),
      .mapped_i(flag_mapped),
      .decoded_i(flag_decoded),
      .chain_i(flag_chain),
      .stopped_i(flag_stopped),
      .full_i(flag_full),
      .revoke_i(flag_revoke),
      .comp_nonzero_i(comp_nonzero_i),
      .flags_o(flags_o),
      .uncorr_rows_o(uncorr_rows_o),
      .result_valid_o(result_valid_o),
      .result_failed_o(result_failed_o),
      .block_decoded_o(block_decoded_o)
  );

`ifndef SYNTHESIS
  cycle_t assert_since_start;
  logic   assert_started_q;

  assign assert_since_start = cycle - period_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_started_q <= 1'b0;
    end else if (period_start) begin
      assert_started_q <= 1'b1;
    end
  end

  // Every flip of a period has landed by s + T_SCHED, also in an overrun. The period logic
  // sees s WORD_DELAY cycles late. Crossing updates into
  // a set that is not frozen may still be queued then, so they are checked only after a
  // sequence that ended in time.
  flips_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      assert_started_q && assert_since_start == cycle_t'(T_SCHED - WORD_DELAY)
      |-> flips_idle_i && addr_empty);

  updates_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      assert_started_q && seq_idle && assert_since_start == cycle_t'(T_SCHED - WORD_DELAY)
      |-> route_empty && queues_empty_i);

  no_flip_late_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      assert_started_q && flip_valid_o
      |-> assert_since_start < cycle_t'(T_SCHED - WORD_DELAY) || !seq_idle);

  decoders_clocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|resp_i[0].valid) |-> dec_enable_o);

  seq_activity_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> seq_active);
`endif

endmodule
