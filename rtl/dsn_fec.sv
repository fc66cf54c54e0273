// Daisen-FEC top level
//
// Transmit: client FIFO and framer, staircase encoder, optional RS encoder,
// scrambler, optional error inserter. Receive: aligner, arrival syndromes,
// window memory, staircase decode core, optional RS decoder, deframer.
// Registers and the monitor sit on APB. One clock, one reset.
module dsn_fec
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type dep_word_t = dsn_fec_pkg::dep_word_t,
    parameter type tx_word_t = dsn_fec_pkg::tx_word_t,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    parameter type apb_req_t = dsn_fec_pkg::apb_req_t,
    parameter type apb_resp_t = dsn_fec_pkg::apb_resp_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  test_mode_i,
    // receive line, one valid per lane
    input  logic [LINE_LANES-1:0] rx_line_valid_i,
    input  logic [    WORD_W-1:0] rx_line_data_i,
    // receive client
    output logic                  rx_client_tvalid_o,
    output logic [    WORD_W-1:0] rx_client_tdata_o,
    output logic                  rx_client_tlast_o,
    output logic [   TUSER_W-1:0] rx_client_tuser_o,
    // transmit client
    input  logic                  tx_client_tvalid_i,
    output logic                  tx_client_tready_o,
    input  logic [    WORD_W-1:0] tx_client_tdata_i,
    // transmit line
    input  logic                  tx_line_ready_i,
    output logic                  tx_line_valid_o,
    output logic [    WORD_W-1:0] tx_line_data_o,
    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // Resets
  logic      sys_rst_n;
  logic      tx_rst_n;
  logic      rx_rst_n;

  // The monitor inside the register block takes its thresholds itself
  // verilator lint_off UNUSEDSIGNAL
  dsn_ctrl_t ctrl;
  // verilator lint_on UNUSEDSIGNAL

  dsn_reset_sync u_sys_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(sys_rst_n)
  );

  dsn_reset_sync u_tx_reset (
      .clk(clk),
      .rst_n(sys_rst_n & ~ctrl.tx_reset),
      .rst_sync_n(tx_rst_n)
  );

  dsn_reset_sync u_rx_reset (
      .clk(clk),
      .rst_n(sys_rst_n & ~ctrl.rx_reset),
      .rst_sync_n(rx_rst_n)
  );

  // Registers and monitor
  apb_req_t                   apb_req;
  apb_resp_t                  apb_resp;
  dsn_event_t                 events;
  logic       [LATENCY_W-1:0] latency_active;

  assign apb_req.psel    = psel_i;
  assign apb_req.penable = penable_i;
  assign apb_req.pwrite  = pwrite_i;
  assign apb_req.paddr   = paddr_i;
  assign apb_req.pwdata  = pwdata_i;
  assign apb_req.pstrb   = pstrb_i;
  assign apb_req.pprot   = pprot_i;
  assign prdata_o        = apb_resp.prdata;
  assign pready_o        = apb_resp.pready;
  assign pslverr_o       = apb_resp.pslverr;

  dsn_regs #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_regs (
      .clk(clk),
      .rst_n(sys_rst_n),
      .apb_req_i(apb_req),
      .apb_resp_o(apb_resp),
      .ctrl_o(ctrl),
      .events_i(events),
      .latency_active_i(latency_active),
      .irq_o(irq_o)
  );

  // Latency taken when the receive datapath leaves reset
  logic latency_taken;

  always_ff @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      latency_taken  <= 1'b0;
      latency_active <= LATENCY_W'(LATENCY_DEFAULT);
    end else if (!latency_taken) begin
      latency_taken <= 1'b1;
      latency_active <= (ctrl.latency < LATENCY_W'(LATENCY_MIN)) ? LATENCY_W'(LATENCY_MIN)
          : ctrl.latency;
    end
  end

  // Transmit path
  tx_word_t               tx_frame_word;
  tx_word_t               tx_sc_word;
  tx_word_t               tx_coded_word;
  logic                   framer_line_valid;
  logic                   framer_line_ready;
  logic      [WORD_W-1:0] framer_line_data;
  logic                   tx_fill_event;
  logic                   tx_frame_event;
  fec_mode_e              tx_announced;
  fec_mode_e              tx_applied;

  dsn_tx_framer #(
      .CFG(CFG),
      .tx_word_t(tx_word_t)
  ) u_tx_framer (
      .clk(clk),
      .rst_n(tx_rst_n),
      .client_tvalid_i(tx_client_tvalid_i),
      .client_tready_o(tx_client_tready_o),
      .client_tdata_i(tx_client_tdata_i),
      .mode_i(ctrl.tx_mode),
      .enc_o(tx_frame_word),
      .enc_i(tx_coded_word),
      .line_valid_o(framer_line_valid),
      .line_ready_i(framer_line_ready),
      .line_data_o(framer_line_data),
      .announced_o(tx_announced),
      .applied_o(tx_applied),
      .fill_event_o(tx_fill_event),
      .frame_event_o(tx_frame_event)
  );

  dsn_sc_encoder #(
      .CFG(CFG),
      .tx_word_t(tx_word_t)
  ) u_sc_encoder (
      .clk  (clk),
      .rst_n(tx_rst_n),
      .in_i (tx_frame_word),
      .out_o(tx_sc_word)
  );

  if (CFG.rs_enable) begin : g_rs_encoder
    dsn_tx_rs_stage #(
        .CFG(CFG),
        .tx_word_t(tx_word_t)
    ) u_rs_stage (
        .clk  (clk),
        .rst_n(tx_rst_n),
        .in_i (tx_sc_word),
        .out_o(tx_coded_word)
    );
  end else begin : g_no_rs_encoder
    assign tx_coded_word = tx_sc_word;
  end

  if (CFG.err_ins_enable) begin : g_err_inserter
    dsn_err_inserter #(
        .CFG(CFG)
    ) u_err_inserter (
        .clk(clk),
        .rst_n(tx_rst_n),
        .rate_i(ctrl.errins_rate),
        .enable_i(ctrl.errins_enable),
        .in_valid_i(framer_line_valid),
        .in_ready_o(framer_line_ready),
        .in_data_i(framer_line_data),
        .out_valid_o(tx_line_valid_o),
        .out_ready_i(tx_line_ready_i),
        .out_data_o(tx_line_data_o)
    );
  end else begin : g_no_err_inserter
    assign tx_line_valid_o   = framer_line_valid;
    assign framer_line_ready = tx_line_ready_i;
    assign tx_line_data_o    = framer_line_data;
  end

  // Receive input, line or loopback
  logic              rx_in_valid;
  logic [WORD_W-1:0] rx_in_data;

  assign rx_in_valid = ctrl.loopback ? (tx_line_valid_o & tx_line_ready_i) : rx_line_valid_i[0];
  assign rx_in_data  = ctrl.loopback ? tx_line_data_o : rx_line_data_i;

  // Lane mode follows the register while the receive datapath is in reset and holds after
  logic four_lane;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      four_lane <= 1'b0;
    end else if (!rx_rst_n) begin
      four_lane <= ctrl.four_lane;
    end
  end

  // Deskew, four-lane mode only
  logic    [LINE_LANES-1:0] rx_lane_valid;
  logic                     deskew_valid;
  logic    [    WORD_W-1:0] deskew_data;
  logic                     deskew_force_oof;
  logic                     lanes_leave;
  deskew_t                  deskew_status;

  assign rx_lane_valid = ctrl.loopback ? {LINE_LANES{tx_line_valid_o & tx_line_ready_i}}
      : rx_line_valid_i;

  dsn_rx_deskew #(
      .CFG(CFG)
  ) u_rx_deskew (
      .clk(clk),
      .rst_n(rx_rst_n),
      .test_mode_i(test_mode_i),
      .enable_i(four_lane),
      .line_valid_i(rx_lane_valid),
      .line_data_i(rx_in_data),
      .word_valid_o(deskew_valid),
      .word_data_o(deskew_data),
      .force_oof_o(deskew_force_oof),
      .leave_i(lanes_leave),
      .status_o(deskew_status)
  );

  // Aligner input, no added cycle in one-lane mode
  logic              align_valid;
  logic [WORD_W-1:0] align_data;

  assign align_valid = four_lane ? deskew_valid : rx_in_valid;
  assign align_data  = four_lane ? deskew_data : rx_in_data;

  // Decode results that the aligner counts
  logic     decode_result_valid;
  logic     decode_result_failed;
  logic     decoded;

  // Aligner
  rx_word_t rx_word;
  logic     rx_valid_ahead;
  logic     in_frame;
  logic     lof;
  logic     mf_locked;
  logic     oof_event;
  logic     lof_event;
  logic     mf_lost_event;
  logic     rx_mode_event;

  dsn_rx_aligner #(
      .CFG(CFG),
      .rx_word_t(rx_word_t)
  ) u_rx_aligner (
      .clk(clk),
      .rst_n(rx_rst_n),
      .line_valid_i(align_valid),
      .line_data_i(align_data),
      .force_mode_i(ctrl.rx_force),
      .force_oof_i(deskew_force_oof),
      .four_lane_i(four_lane),
      .result_valid_i(decode_result_valid),
      .result_failed_i(decode_result_failed),
      .decoded_i(decoded),
      .leave_lanes_o(lanes_leave),
      .word_o(rx_word),
      .valid_ahead_o(rx_valid_ahead),
      .in_frame_o(in_frame),
      .lof_o(lof),
      .mf_locked_o(mf_locked),
      .oof_event_o(oof_event),
      .lof_event_o(lof_event),
      .mf_lost_event_o(mf_lost_event),
      .mode_event_o(rx_mode_event)
  );

  // Staircase arrival and decode core
  row_syn_t   [ARRIVAL_ROWS-1:0] row_syn;
  col_load_t                     col_load;
  blk_event_t                    blk_complete;
  flip_t      [  FLIP_GROUP-1:0] sc_flip;
  logic                          sc_flip_valid;
  logic                          sc_flip_ready;
  logic                          flips_idle;
  blk_flags_t                    sc_flags;
  logic       [             9:0] uncorr_rows;
  logic                          overrun_event;
  logic                          dec_active;
  logic                          period_start;
  logic                          sc_result_valid;
  logic                          sc_result_failed;
  logic                          sc_block_decoded;

  dsn_sc_arrival #(
      .CFG(CFG),
      .rx_word_t(rx_word_t)
  ) u_sc_arrival (
      .clk(clk),
      .rst_n(rx_rst_n),
      .word_i(rx_word),
      .row_syn_o(row_syn),
      .col_load_o(col_load),
      .complete_o(blk_complete)
  );

  // DEC_CFG beside the start word. The sequencer takes it with the period start, which comes
  // D_ALIGN cycles after the arrival for the aligner, WORD_DELAY for the scheduler's input
  // register and two in its period logic, so the value is delayed by as much to be the one
  // of the arrival cycle.
  localparam int unsigned DEC_CFG_DELAY = D_ALIGN + dsn_sched_pkg::WORD_DELAY + 2;

  logic [DEC_CFG_DELAY-1:0][3:0] passes_pipe_q;
  logic [DEC_CFG_DELAY-1:0][3:0] veto_passes_pipe_q;

  always_ff @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      passes_pipe_q      <= '0;
      veto_passes_pipe_q <= '0;
    end else begin
      passes_pipe_q      <= {passes_pipe_q[DEC_CFG_DELAY-2:0], ctrl.passes};
      veto_passes_pipe_q <= {veto_passes_pipe_q[DEC_CFG_DELAY-2:0], ctrl.veto_passes};
    end
  end

  dsn_sc_decode_core #(
      .CFG(CFG),
      .rx_word_t(rx_word_t),
      .flip_t(flip_t)
  ) u_sc_decode_core (
      .clk(clk),
      .rst_n(rx_rst_n),
      .test_mode_i(test_mode_i),
      .word_i(rx_word),
      .row_syn_i(row_syn),
      .col_load_i(col_load),
      .complete_i(blk_complete),
      .latency_i(latency_active),
      .passes_i(passes_pipe_q[DEC_CFG_DELAY-1]),
      .veto_passes_i(veto_passes_pipe_q[DEC_CFG_DELAY-1]),
      .flip_o(sc_flip),
      .flip_valid_o(sc_flip_valid),
      .flip_ready_i(sc_flip_ready),
      .flips_idle_i(flips_idle),
      .flags_o(sc_flags),
      .uncorr_rows_o(uncorr_rows),
      .overrun_o(overrun_event),
      .dec_active_o(dec_active),
      .period_start_o(period_start),
      .result_valid_o(sc_result_valid),
      .result_failed_o(sc_result_failed),
      .block_decoded_o(sc_block_decoded)
  );

  // RS decoder
  flip_t        [FLIP_GROUP-1:0] rs_flip;
  logic                          rs_flip_valid;
  logic                          rs_flip_ready;
  rs_row_flag_t                  rs_flags;
  logic         [           4:0] uncorr_cw;
  logic                          rs_result_valid;
  logic                          rs_result_failed;

  if (CFG.rs_enable) begin : g_rs_decoder
    dsn_rx_rs_stage #(
        .CFG(CFG),
        .rx_word_t(rx_word_t),
        .flip_t(flip_t)
    ) u_rs_stage (
        .clk(clk),
        .rst_n(rx_rst_n),
        .word_i(rx_word),
        .fix_o(rs_flip),
        .fix_valid_o(rs_flip_valid),
        .fix_ready_i(rs_flip_ready),
        .flags_o(rs_flags),
        .uncorr_cw_o(uncorr_cw),
        .result_valid_o(rs_result_valid),
        .result_failed_o(rs_result_failed)
    );
  end else begin : g_no_rs_decoder
    // verilator lint_off UNUSEDSIGNAL
    logic unused_rs_ready;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_rs_ready  = rs_flip_ready;
    assign rs_flip          = '0;
    assign rs_flip_valid    = 1'b0;
    assign rs_flags         = '0;
    assign uncorr_cw        = '0;
    assign rs_result_valid  = 1'b0;
    assign rs_result_failed = 1'b0;
  end

  // The two decoders give results in one cycle only around a mode switch, and then a pass
  // of either one wins
  assign decode_result_valid = sc_result_valid || rs_result_valid;
  assign decode_result_failed = (sc_result_failed || !sc_result_valid)
      && (rs_result_failed || !rs_result_valid) && decode_result_valid;

  // Every RS result comes from a frame whose four rows were decoded
  assign decoded = sc_block_decoded || rs_result_valid;

  // Window memory
  dep_word_t   dep_word;
  flip_count_t flip_count;
  logic        early_event;

  dsn_window_memory #(
      .CFG(CFG),
      .rx_word_t(rx_word_t),
      .dep_word_t(dep_word_t),
      .flip_t(flip_t)
  ) u_window_memory (
      .clk(clk),
      .rst_n(rx_rst_n),
      .latency_i(latency_active),
      .word_i(rx_word),
      .arrival_ahead_i(rx_valid_ahead),
      .dep_o(dep_word),
      .sc_flip_i(sc_flip),
      .sc_flip_valid_i(sc_flip_valid),
      .sc_flip_ready_o(sc_flip_ready),
      .rs_flip_i(rs_flip),
      .rs_flip_valid_i(rs_flip_valid),
      .rs_flip_ready_o(rs_flip_ready),
      .sc_flips_idle_o(flips_idle),
      .flip_count_o(flip_count),
      .early_o(early_event)
  );

  // Deframer
  dsn_rx_deframer #(
      .CFG(CFG),
      .dep_word_t(dep_word_t)
  ) u_rx_deframer (
      .clk(clk),
      .rst_n(rx_rst_n),
      .dep_i(dep_word),
      .sc_flags_i(sc_flags),
      .rs_flags_i(rs_flags),
      .tvalid_o(rx_client_tvalid_o),
      .tdata_o(rx_client_tdata_o),
      .tlast_o(rx_client_tlast_o),
      .tuser_o(rx_client_tuser_o)
  );

  // Flips handed to the window memory, by decoder
  logic [5:0] sc_flips;
  logic [5:0] rs_flips;

  always_comb begin
    sc_flips = '0;
    rs_flips = '0;
    for (int f = 0; f < FLIP_GROUP; f++) begin
      sc_flips += 6'(sc_flip_valid && sc_flip_ready && sc_flip[f].valid);
      rs_flips += 6'(rs_flip_valid && rs_flip_ready && rs_flip[f].valid);
    end
  end

  // Monitor events
  always_comb begin
    events                = '0;
    events.in_frame       = in_frame;
    events.lof            = lof;
    events.mf_locked      = mf_locked;
    events.rx_mode        = rx_word.mode;
    events.tx_announced   = tx_announced;
    events.tx_applied     = tx_applied;
    events.oof_event      = oof_event;
    events.lof_event      = lof_event;
    events.mf_lost_event  = mf_lost_event;
    events.rx_mode_event  = rx_mode_event;
    events.frame_event    = rx_word.valid && (rx_word.word_index == '0);
    events.flush_event    = rx_word.valid && rx_word.flush;
    events.period_event   = period_start;
    events.sc_flips       = sc_flips;
    events.rs_flips       = rs_flips;
    events.flips          = flip_count;
    events.uncorr_rows    = uncorr_rows;
    events.uncorr_cw      = uncorr_cw;
    events.overrun_event  = overrun_event;
    events.early_event    = early_event;
    events.fill_event     = tx_fill_event;
    events.tx_frame_event = tx_frame_event;
    events.dec_active     = dec_active;
    events.four_lane      = four_lane;
    events.deskew         = deskew_status;
  end

endmodule
