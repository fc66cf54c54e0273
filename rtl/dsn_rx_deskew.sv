// Four-lane deskew unit in front of the receive aligner. Each physical lane has its own
// aligner, which finds the lane's marks and bit-aligns its words, and its own FIFO, and the
// reassembly joins one word of every lane into a frame-aligned line word. In one-lane mode
// the unit's clock is gated off and its outputs stay at their reset values.
module dsn_rx_deskew
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type lane_word_t = dsn_fec_pkg::lane_word_t,
    parameter type lane_status_t = dsn_fec_pkg::lane_status_t,
    parameter type deskew_t = dsn_fec_pkg::deskew_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         test_mode_i,
    // four-lane mode in use, steady while out of reset
    input  logic                         enable_i,
    input  logic    [CFG.line_lanes-1:0] line_valid_i,
    input  logic    [CFG.word_width-1:0] line_data_i,
    output logic                         word_valid_o,
    output logic    [CFG.word_width-1:0] word_data_o,
    output logic                         force_oof_o,
    // The receive aligner's frames do not decode, every lane leaves its mark
    input  logic                         leave_i,
    output deskew_t                      status_o
);

  localparam int unsigned LANES = CFG.line_lanes;
  localparam int unsigned LANE_BITS = CFG.word_width / LANES;
  localparam int unsigned FIFO_ROWS = (CFG.skew_limit < 2) ? 2 : 1 << $clog2(CFG.skew_limit);
  localparam int unsigned LEVEL_W = $clog2(2 * FIFO_ROWS + 4 + 4 + 1);

  // Clock gate, open while the reset is asserted. The unit's reset comes from a synchronizer
  // that may start low, so with the gate shut its flops would see neither an edge of the
  // reset nor a clock and keep their start values in one-lane mode.
  logic gclk;
  logic gate_enable;

  assign gate_enable = enable_i || !rst_n;

  dsn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable_i (gate_enable),
      .test_en_i(test_mode_i),
      .gclk     (gclk)
  );

  // Lane aligners
  lane_word_t   [LANES-1:0] lane_word;
  lane_status_t [LANES-1:0] lane_status;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    dsn_rx_lane_align #(
        .CFG(CFG),
        .lane_word_t(lane_word_t),
        .lane_status_t(lane_status_t)
    ) u_lane_align (
        .clk     (gclk),
        .rst_n   (rst_n),
        .valid_i (line_valid_i[lane]),
        .data_i  (line_data_i[lane*LANE_BITS+:LANE_BITS]),
        .leave_i (leave_i),
        .word_o  (lane_word[lane]),
        .status_o(lane_status[lane])
    );
  end

  // Lane FIFOs
  lane_word_t [LANES-1:0]              push;
  lane_word_t [LANES-1:0]              head;
  logic       [LANES-1:0][LEVEL_W-1:0] level;
  logic                                flush;
  logic                                pop;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fifo
    dsn_rx_lane_fifo #(
        .CFG(CFG),
        .lane_word_t(lane_word_t)
    ) u_lane_fifo (
        .clk    (gclk),
        .rst_n  (rst_n),
        .flush_i(flush),
        .word_i (push[lane]),
        .pop_i  (pop),
        .head_o (head[lane]),
        .level_o(level[lane])
    );
  end

  // Reassembly
  dsn_rx_lane_reassembly #(
      .CFG(CFG),
      .lane_word_t(lane_word_t),
      .lane_status_t(lane_status_t),
      .deskew_t(deskew_t),
      .LEVEL_W(LEVEL_W)
  ) u_reassembly (
      .clk          (gclk),
      .rst_n        (rst_n),
      .enable_i     (enable_i),
      .lane_word_i  (lane_word),
      .lane_status_i(lane_status),
      .push_o       (push),
      .flush_o      (flush),
      .head_i       (head),
      .level_i      (level),
      .pop_o        (pop),
      .word_valid_o (word_valid_o),
      .word_data_o  (word_data_o),
      .force_oof_o  (force_oof_o),
      .status_o     (status_o)
  );

`ifndef SYNTHESIS
  // The lane mode is fixed while the unit is out of reset. It may change with the edge
  // that ends the reset, so the check starts a cycle later.
  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> $stable(enable_i));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |-> !word_valid_o && !force_oof_o);
`endif

endmodule
