// Transmit framer: client FIFO, frame builder, scrambler and line buffer. Frame words go
// out to the encoder chain valid-only and come back, in order and after a fixed delay,
// into the scrambler. A word is sent only when the line buffer has room for it and for
// every word still in the encoders, so nothing inside them needs backpressure.
module dsn_tx_framer #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type tx_word_t = dsn_fec_pkg::tx_word_t
) (
    input  logic                                             clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                             rst_n,
    // verilator lint_on SYNCASYNCNET
    // client
    input  logic                                             client_tvalid_i,
    output logic                                             client_tready_o,
    input  logic                   [dsn_fec_pkg::WORD_W-1:0] client_tdata_i,
    input  dsn_fec_pkg::fec_mode_e                           mode_i,
    // encoder chain
    output tx_word_t                                         enc_o,
    input  tx_word_t                                         enc_i,
    // line
    output logic                                             line_valid_o,
    input  logic                                             line_ready_i,
    output logic                   [dsn_fec_pkg::WORD_W-1:0] line_data_o,
    // shadows and events
    output dsn_fec_pkg::fec_mode_e                           announced_o,
    output dsn_fec_pkg::fec_mode_e                           applied_o,
    output logic                                             fill_event_o,
    output logic                                             frame_event_o
);

  import dsn_fec_pkg::*;

  localparam int unsigned FIFO_DEPTH = 256;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned LINE_DEPTH = 32;
  localparam int unsigned START_FILL = 1;
  // Staircase encoder and RS stage
  localparam int unsigned ENC_LATENCY = 4 + (CFG.rs_enable ? 4 : 0);
  // The line buffer lets us run only as far ahead of the line as the pipeline needs. A
  // payload count is fixed that far ahead of its frame on the line, so a larger lead
  // after a line stall would leave too few client words for a full frame.
  localparam int unsigned LINE_LIMIT = ENC_LATENCY + 3 + START_FILL + 1;

  logic               head_valid;
  logic [ WORD_W-1:0] head_data;
  logic               pop;
  logic [LEVEL_W-1:0] settled;
  logic               room;
  logic               reserve;
  logic               scrambled_valid;
  logic [ WORD_W-1:0] scrambled_data;

  dsn_tx_client_fifo #(
      .DEPTH(FIFO_DEPTH),
      .PREFETCH(PREFETCH)
  ) u_client_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid_i(client_tvalid_i),
      .push_ready_o(client_tready_o),
      .push_data_i(client_tdata_i),
      .pop_i(pop),
      .head_valid_o(head_valid),
      .head_data_o(head_data),
      .settled_o(settled)
  );

  dsn_tx_gearbox #(
      .tx_word_t(tx_word_t),
      .LEVEL_W  (LEVEL_W)
  ) u_gearbox (
      .clk(clk),
      .rst_n(rst_n),
      .mode_i(mode_i),
      .head_valid_i(head_valid),
      .head_data_i(head_data),
      .pop_o(pop),
      .settled_i(settled),
      .room_i(room),
      .reserve_o(reserve),
      .enc_o(enc_o),
      .announced_o(announced_o),
      .applied_o(applied_o),
      .fill_event_o(fill_event_o),
      .frame_event_o(frame_event_o)
  );

  dsn_tx_scrambler #(
      .tx_word_t(tx_word_t)
  ) u_scrambler (
      .clk(clk),
      .rst_n(rst_n),
      .in_i(enc_i),
      .out_valid_o(scrambled_valid),
      .out_data_o(scrambled_data)
  );

  dsn_tx_out_buffer #(
      .DEPTH(LINE_DEPTH),
      .LIMIT(LINE_LIMIT),
      .START_FILL(START_FILL)
  ) u_out_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_i(reserve),
      .room_o(room),
      .write_i(scrambled_valid),
      .write_data_i(scrambled_data),
      .line_valid_o(line_valid_o),
      .line_ready_i(line_ready_i),
      .line_data_o(line_data_o)
  );

`ifndef SYNTHESIS
  localparam int unsigned FLIGHT_W = $clog2(LINE_DEPTH + 1);

  logic [FLIGHT_W-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(enc_o.valid) - FLIGHT_W'(enc_i.valid);
    end
  end

  initial begin
    assert (CFG.block_size == BLOCK_SIZE)
    else $error("transmit framer is built for the full staircase block");
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !client_tready_o);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !line_valid_o);

  // Encoders return every word, never more than they were given
  a_no_extra_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_i.valid |-> in_flight != '0 || enc_o.valid);

  a_encoder_latency :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) <= ENC_LATENCY);

  a_line_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_data_o
  ));
`endif

endmodule
