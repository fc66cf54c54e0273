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
    output logic         [           4:0] uncorr_cw_o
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

  // verilator lint_off UNUSEDSIGNAL
  logic unused_corrected;
  assign unused_corrected = ^corrected_bytes;
  // verilator lint_on UNUSEDSIGNAL

endmodule
