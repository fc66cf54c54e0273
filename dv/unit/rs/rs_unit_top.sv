// RS codec unit testbench top, flat ports for the C++ harness
module rs_unit_top (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     enc_in_valid,
    input  logic [                          dsn_fec_pkg::WORD_W-1:0] enc_in_data,
    input  logic [                    dsn_fec_pkg::WORD_INDEX_W-1:0] enc_in_word_index,
    output logic                                                     enc_out_valid,
    output logic [                          dsn_fec_pkg::WORD_W-1:0] enc_out_data,
    output logic [                    dsn_fec_pkg::WORD_INDEX_W-1:0] enc_out_word_index,
    input  logic                                                     dec_in_valid,
    input  logic [                          dsn_fec_pkg::WORD_W-1:0] dec_in_data,
    input  logic [                    dsn_fec_pkg::WORD_INDEX_W-1:0] dec_in_word_index,
    input  logic [                   dsn_fec_pkg::FRAME_INDEX_W-1:0] dec_in_frame_index,
    input  logic                                                     dec_in_mf_locked,
    input  logic                                                     dec_in_rs_mode,
    input  logic                                                     dec_in_flush,
    input  logic [                      dsn_fec_pkg::WIN_ADDR_W-1:0] dec_in_addr,
    output logic [                        dsn_rs_pkg::FIX_FLIPS-1:0] fix_valid_bits,
    output logic [dsn_rs_pkg::FIX_FLIPS*dsn_fec_pkg::WIN_ADDR_W-1:0] fix_addr_bits,
    output logic [dsn_rs_pkg::FIX_FLIPS*dsn_fec_pkg::WORD_BIT_W-1:0] fix_bit_bits,
    output logic                                                     fix_valid,
    input  logic                                                     fix_ready,
    output logic                                                     flag_valid,
    output logic                                                     flag_decoded,
    output logic [                   dsn_fec_pkg::FRAME_INDEX_W-1:0] flag_frame_index,
    output logic [                      dsn_rs_pkg::FRAME_ROW_W-1:0] flag_frame_row,
    output logic [                        dsn_rs_pkg::CODEWORDS-1:0] flag_uncorrectable,
    output logic [                dsn_rs_pkg::CORRECTED_COUNT_W-1:0] corrected_bytes,
    output logic [                 dsn_rs_pkg::CODEWORD_COUNT_W-1:0] uncorrectable_count
);

  import dsn_fec_pkg::*;
  import dsn_rs_pkg::*;

  dsn_rs_encoder u_encoder (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid_i      (enc_in_valid),
      .in_data_i       (enc_in_data),
      .in_word_index_i (enc_in_word_index),
      .out_valid_o     (enc_out_valid),
      .out_data_o      (enc_out_data),
      .out_word_index_o(enc_out_word_index)
  );

  rx_word_t                     dec_word;
  flip_t        [FIX_FLIPS-1:0] fix;
  rs_row_flag_t                 row_flag;

  always_comb begin
    dec_word             = '0;
    dec_word.valid       = dec_in_valid;
    dec_word.data        = dec_in_data;
    dec_word.word_index  = dec_in_word_index;
    dec_word.frame_index = dec_in_frame_index;
    dec_word.mf_locked   = dec_in_mf_locked;
    dec_word.mode        = dec_in_rs_mode ? MODE_RS : MODE_STAIRCASE;
    dec_word.addr        = dec_in_addr;
    dec_word.flush       = dec_in_flush;
  end

  dsn_rs_decoder u_decoder (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_i             (dec_word),
      .in_addr_i        (dec_in_addr),
      .fix_o            (fix),
      .fix_valid_o      (fix_valid),
      .fix_ready_i      (fix_ready),
      .row_flag_o       (row_flag),
      .corrected_bytes_o(corrected_bytes),
      .uncorrectable_o  (uncorrectable_count)
  );

  always_comb begin
    for (int unsigned j = 0; j < FIX_FLIPS; j++) begin
      fix_valid_bits[j]                       = fix[j].valid;
      fix_addr_bits[WIN_ADDR_W*j+:WIN_ADDR_W] = fix[j].addr;
      fix_bit_bits[WORD_BIT_W*j+:WORD_BIT_W]  = fix[j].bit_index;
    end
  end

  assign flag_valid         = row_flag.valid;
  assign flag_decoded       = row_flag.decoded;
  assign flag_frame_index   = row_flag.frame_index;
  assign flag_frame_row     = row_flag.frame_row;
  assign flag_uncorrectable = row_flag.uncorrectable;

endmodule
