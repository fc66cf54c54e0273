// RS decoder stage of the receive path
module dsn_rx_rs_stage
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type flip_t = dsn_fec_pkg::flip_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  rx_word_t                      word_i,
    output flip_t        [FLIP_GROUP-1:0] fix_o,
    output logic                          fix_valid_o,
    input  logic                          fix_ready_i,
    output rs_row_flag_t                  flags_o,
    output logic         [           4:0] uncorr_cw_o,
    // decoded frame results for the aligner
    output logic                          result_valid_o,
    output logic                          result_failed_o
);

  logic [ dsn_rs_pkg::CODEWORD_COUNT_W-1:0] uncorrectable;

  // Corrected bytes are counted as flips by the window memory
  logic [dsn_rs_pkg::CORRECTED_COUNT_W-1:0] corrected_bytes;

  dsn_rs_decoder #(
      .CFG(CFG),
      .word_t(rx_word_t),
      .flip_t(flip_t)
  ) u_rs_decoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_i(word_i),
      .in_addr_i(word_i.addr),
      .fix_o(fix_o),
      .fix_valid_o(fix_valid_o),
      .fix_ready_i(fix_ready_i),
      .row_flag_o(flags_o),
      .corrected_bytes_o(corrected_bytes),
      .uncorrectable_o(uncorrectable)
  );

  // The count is meaningful only with the row flag
  assign uncorr_cw_o = flags_o.valid ? uncorrectable : '0;

  // Frame results. Rows come in order, and a frame gives a result only when its rows 0 to 3
  // were all decoded. It fails when every codeword of the four rows is uncorrectable.
  localparam logic [1:0] LAST_ROW = 2'(FRAME_ROWS - 1);

  logic                     track_valid;
  logic [FRAME_INDEX_W-1:0] track_frame;
  logic [              1:0] track_row;
  logic                     track_failed;
  logic                     row_failed;
  logic                     row_follows;

  assign row_failed = &flags_o.uncorrectable;
  assign row_follows = track_valid && flags_o.frame_index == track_frame
      && flags_o.frame_row == track_row + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid     <= 1'b0;
      track_frame     <= '0;
      track_row       <= '0;
      track_failed    <= 1'b0;
      result_valid_o  <= 1'b0;
      result_failed_o <= 1'b0;
    end else begin
      result_valid_o  <= 1'b0;
      result_failed_o <= 1'b0;
      if (flags_o.valid && flags_o.decoded) begin
        track_frame <= flags_o.frame_index;
        track_row   <= flags_o.frame_row;
        if (flags_o.frame_row == '0) begin
          track_valid  <= 1'b1;
          track_failed <= row_failed;
        end else if (row_follows && flags_o.frame_row == LAST_ROW) begin
          track_valid     <= 1'b0;
          result_valid_o  <= 1'b1;
          result_failed_o <= track_failed && row_failed;
        end else begin
          track_valid  <= row_follows;
          track_failed <= track_failed && row_failed;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_corrected;
  assign unused_corrected = ^corrected_bytes;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  a_result_failed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) result_failed_o |-> result_valid_o);

  a_result_after_row :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid_o |-> $past(
      flags_o.valid && flags_o.frame_row == LAST_ROW
  ));
`endif

endmodule
