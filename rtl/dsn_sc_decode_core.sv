// Staircase decode core: the syndrome store, the window scheduler and sixteen component
// decoders. Arrival states and column loads go into the store, the scheduler decodes the
// live sets of every period through the decoders, and accepted flips leave for the window
// memory. The decoders run on gated clocks that stop whenever no group is in flight.
module dsn_sc_decode_core #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    parameter type row_syn_t = dsn_fec_pkg::row_syn_t,
    parameter type col_load_t = dsn_fec_pkg::col_load_t,
    parameter type blk_event_t = dsn_fec_pkg::blk_event_t,
    parameter type blk_flags_t = dsn_fec_pkg::blk_flags_t,
    parameter type req_t = dsn_fec_pkg::bch_req_t,
    parameter type resp_t = dsn_fec_pkg::bch_resp_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned FLIPS_PER_COMP = CFG.t,
    localparam int unsigned GROUP_FLIPS = LANES * FLIPS_PER_COMP,
    localparam int unsigned LATENCY_W = dsn_fec_pkg::latency_width(CFG)
) (
    input  logic                                       clk,
    // Assertions sample the reset synchronously through disable iff, which is intended.
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                       test_mode_i,
    input  rx_word_t                                   word_i,
    input  row_syn_t   [dsn_fec_pkg::ARRIVAL_ROWS-1:0] row_syn_i,
    input  col_load_t                                  col_load_i,
    input  blk_event_t                                 complete_i,
    input  logic       [                LATENCY_W-1:0] latency_i,
    input  logic       [                          3:0] passes_i,
    input  logic       [                          3:0] veto_passes_i,
    output flip_t      [              GROUP_FLIPS-1:0] flip_o,
    output logic                                       flip_valid_o,
    input  logic                                       flip_ready_i,
    input  logic                                       flips_idle_i,
    output blk_flags_t                                 flags_o,
    output logic       [                          9:0] uncorr_rows_o,
    output logic                                       overrun_o,
    output logic                                       dec_active_o,
    output logic                                       period_start_o,
    output logic                                       result_valid_o,
    output logic                                       result_failed_o,
    output logic                                       block_decoded_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned OUTSTANDING = outstanding(CFG);
  localparam int unsigned NEAR_DEPTH = near_depth(CFG);
  localparam int unsigned ARRIVING_DEPTH = arriving_depth(CFG);

  // One XOR update of a store entry inside a lane, at this size
  typedef struct packed {
    logic               valid;
    slot_t              slot;
    logic [GROUP_W-1:0] entry;
    logic [STATE_W-1:0] value;
  } store_upd_t;

  // Store and scheduler
  slot_t      [   TAGS-1:0]                tag_slot;
  logic       [   TAGS-1:0]                tag_mapped;
  logic                                    col_valid;
  slot_t                                   col_slot;
  logic                                    clear_valid;
  slot_t                                   clear_slot;
  store_upd_t [  LANES-1:0]                own;
  store_upd_t [  LANES-1:0][UPD_PORTS-1:0] upd;
  slot_t                                   arriving_slot;
  logic       [  LANES-1:0]                lane_ready;
  slot_t                                   read_slot;
  logic       [GROUP_W-1:0]                read_entry;
  logic       [  LANES-1:0][  STATE_W-1:0] read_state;
  logic       [  SLOTS-1:0][   GROUPS-1:0] group_nonzero;
  logic       [  SLOTS-1:0][   GROUPS-1:0] group_active;
  logic       [  LANES-1:0]                fail;
  logic       [  SLOTS-1:0][    COMPS-1:0] comp_nonzero;
  logic       [  SLOTS-1:0]                slot_busy;
  logic                                    queues_empty;

  // Rows land in the store one cycle after they arrive, so the scheduler learns of a complete
  // block one cycle later too
  blk_event_t                              complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else begin
      complete_q <= complete_i;
    end
  end

  dsn_syndrome_store #(
      .CFG(CFG),
      .NEAR_DEPTH(NEAR_DEPTH),
      .ARRIVING_DEPTH(ARRIVING_DEPTH),
      .row_syn_t(row_syn_t),
      .col_load_t(col_load_t),
      .upd_t(store_upd_t)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode_i(test_mode_i),
      .row_syn_i(row_syn_i),
      .tag_slot_i(tag_slot),
      .tag_mapped_i(tag_mapped),
      .col_load_i(col_load_i),
      .col_valid_i(col_valid),
      .col_slot_i(col_slot),
      .clear_valid_i(clear_valid),
      .clear_slot_i(clear_slot),
      .own_i(own),
      .fail_i(fail),
      .upd_i(upd),
      .arriving_slot_i(arriving_slot),
      .lane_ready_o(lane_ready),
      .read_slot_i(read_slot),
      .read_entry_i(read_entry),
      .read_state_o(read_state),
      .group_nonzero_o(group_nonzero),
      .group_active_o(group_active),
      .comp_nonzero_o(comp_nonzero),
      .slot_busy_o(slot_busy),
      .queues_empty_o(queues_empty)
  );

  // The scheduler reads only the valid bit and tag of a column load, and takes them from the
  // block completion, which comes a cycle ahead of the states
  col_load_t col_event;

  always_comb begin
    col_event       = col_load_i;
    col_event.valid = complete_i.valid;
    col_event.block = complete_i.block;
  end

  req_t  [LANES-1:0] dec_req;
  resp_t [LANES-1:0] dec_resp;
  logic              dec_enable;

  dsn_window_scheduler #(
      .CFG(CFG),
      .OUTSTANDING(OUTSTANDING),
      .rx_word_t(rx_word_t),
      .col_load_t(col_load_t),
      .blk_event_t(blk_event_t),
      .blk_flags_t(blk_flags_t),
      .flip_t(flip_t),
      .req_t(req_t),
      .resp_t(resp_t),
      .upd_t(store_upd_t)
  ) u_scheduler (
      .clk(clk),
      .rst_n(rst_n),
      .word_i(word_i),
      .complete_i(complete_q),
      .col_load_i(col_event),
      .latency_i(latency_i),
      .passes_i(passes_i),
      .veto_passes_i(veto_passes_i),
      .tag_slot_o(tag_slot),
      .tag_mapped_o(tag_mapped),
      .col_valid_o(col_valid),
      .col_slot_o(col_slot),
      .clear_valid_o(clear_valid),
      .clear_slot_o(clear_slot),
      .own_o(own),
      .fail_o(fail),
      .upd_o(upd),
      .arriving_slot_o(arriving_slot),
      .lane_ready_i(lane_ready),
      .read_slot_o(read_slot),
      .read_entry_o(read_entry),
      .read_state_i(read_state),
      .group_nonzero_i(group_nonzero),
      .group_active_i(group_active),
      .comp_nonzero_i(comp_nonzero),
      .slot_busy_i(slot_busy),
      .queues_empty_i(queues_empty),
      .req_o(dec_req),
      .resp_i(dec_resp),
      .dec_enable_o(dec_enable),
      .flip_o(flip_o),
      .flip_valid_o(flip_valid_o),
      .flip_ready_i(flip_ready_i),
      .flips_idle_i(flips_idle_i),
      .flags_o(flags_o),
      .uncorr_rows_o(uncorr_rows_o),
      .overrun_o(overrun_o),
      .period_start_o(period_start_o),
      .result_valid_o(result_valid_o),
      .result_failed_o(result_failed_o),
      .block_decoded_o(block_decoded_o)
  );

  // Component decoders on gated clocks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_decoder
    logic dec_clk;

    dsn_clock_gate u_clock_gate (
        .clk(clk),
        .enable_i(dec_enable),
        .test_en_i(test_mode_i),
        .gclk(dec_clk)
    );

    dsn_bch_decoder #(
        .CFG(CFG),
        .req_t(req_t),
        .resp_t(resp_t)
    ) u_decoder (
        .clk(dec_clk),
        .rst_n(rst_n),
        .req_i(dec_req[lane]),
        .resp_o(dec_resp[lane])
    );
  end

  assign dec_active_o = dec_enable;

`ifndef SYNTHESIS
  // Requests reach the decoders only on enabled clocks
  request_clocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_req[0].valid |-> dec_enable);

  flip_handshake_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_valid_o && !flip_ready_i |=> flip_valid_o);
`endif

endmodule
