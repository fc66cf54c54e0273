// Receive decode path at the formal size: the arrival unit, the decode core and the window
// memory, wired as in dsn_fec
module dsn_rx_decode_path_formal
  import dsn_fec_pkg::*;
#(
    localparam dsn_cfg_t CFG = DSN_CFG_FORMAL,
    localparam int unsigned BLOCK = CFG.block_size,
    localparam int unsigned WORD_BITS = CFG.word_width,
    localparam int unsigned ADDR_W = $clog2(win_words(CFG)),
    localparam int unsigned INDEX_W = $clog2(frame_words(CFG)),
    localparam int unsigned FRAME_W = $clog2(CFG.mf_frames),
    localparam int unsigned FLIPS = CFG.lanes * CFG.t,
    localparam int unsigned LAT_W = latency_width(CFG)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               test_mode_i,
    // Valid of the line word two cycles ahead, as the aligner gives it
    input  logic                                               word_valid_ahead_i,
    input  logic        [WORD_BITS-1:0]                        word_data_i,
    input  logic        [   ADDR_W-1:0]                        word_addr_i,
    input  logic        [  INDEX_W-1:0]                        word_index_i,
    input  logic        [  FRAME_W-1:0]                        frame_index_i,
    input  logic                                               mf_locked_i,
    input  fec_mode_e                                          mode_i,
    input  logic                                               mode_unknown_i,
    input  logic                                               flush_i,
    input  logic        [    LAT_W-1:0]                        latency_i,
    input  logic        [          3:0]                        passes_i,
    input  logic        [          3:0]                        veto_passes_i,
    output logic        [    FLIPS-1:0]                        flip_valid_o,
    output logic        [    FLIPS-1:0][           ADDR_W-1:0] flip_addr_o,
    output logic        [    FLIPS-1:0][$clog2(WORD_BITS)-1:0] flip_bit_o,
    output logic                                               flips_offered_o,
    output logic                                               flips_taken_o,
    output logic                                               complete_valid_o,
    output logic        [          2:0]                        complete_block_o,
    output logic                                               flags_valid_o,
    output logic        [          2:0]                        flags_block_o,
    output logic                                               flags_protected_o,
    output logic        [    BLOCK-1:0]                        bad_row_o,
    output logic        [          9:0]                        uncorr_rows_o,
    output logic                                               overrun_o,
    output logic                                               dec_active_o,
    output logic                                               client_valid_o,
    output logic        [WORD_BITS-1:0]                        client_data_o,
    output logic        [  INDEX_W-1:0]                        client_index_o,
    output logic        [  FRAME_W-1:0]                        client_frame_o,
    output logic                                               client_mf_locked_o,
    output fec_mode_e                                          client_mode_o,
    output logic                                               client_mode_unknown_o,
    output logic                                               client_early_o,
    output flip_count_t                                        flip_count_o,
    output logic                                               early_o
);

  // Port types of this size
  typedef dsn_formal_pkg::rx_word_t word_t;
  typedef dsn_formal_pkg::dep_word_t dep_t;
  typedef dsn_formal_pkg::flip_t flip_item_t;
  typedef dsn_formal_pkg::row_syn_t row_t;
  typedef dsn_formal_pkg::col_load_t col_t;
  typedef dsn_formal_pkg::blk_event_t event_t;
  typedef dsn_formal_pkg::blk_flags_t flags_t;

  word_t                         word;
  row_t       [ARRIVAL_ROWS-1:0] rows;
  col_t                          col;
  event_t                        complete;
  flip_item_t [       FLIPS-1:0] flips;
  flags_t                        flags;
  logic                          flip_ready;
  logic                          flips_idle;
  dep_t                          dep;
  logic       [             1:0] valid_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ahead_q <= '0;
    end else begin
      valid_ahead_q <= {valid_ahead_q[0], word_valid_ahead_i};
    end
  end

  always_comb begin
    word.mode_unknown = mode_unknown_i;
    word.valid        = valid_ahead_q[1];
    word.data         = word_data_i;
    word.addr         = word_addr_i;
    word.word_index   = word_index_i;
    word.frame_index  = frame_index_i;
    word.mf_locked    = mf_locked_i;
    word.mode         = mode_i;
    word.flush        = flush_i;
  end

  dsn_sc_arrival #(
      .CFG(CFG),
      .rx_word_t(word_t),
      .row_syn_t(row_t),
      .col_load_t(col_t),
      .blk_event_t(event_t)
  ) u_sc_arrival (
      .clk(clk),
      .rst_n(rst_n),
      .word_i(word),
      .row_syn_o(rows),
      .col_load_o(col),
      .complete_o(complete)
  );

  dsn_sc_decode_core #(
      .CFG(CFG),
      .rx_word_t(word_t),
      .flip_t(flip_item_t),
      .row_syn_t(row_t),
      .col_load_t(col_t),
      .blk_event_t(event_t),
      .blk_flags_t(flags_t)
  ) u_sc_decode_core (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode_i(test_mode_i),
      .word_i(word),
      .row_syn_i(rows),
      .col_load_i(col),
      .complete_i(complete),
      .latency_i(latency_i),
      .passes_i(passes_i),
      .veto_passes_i(veto_passes_i),
      .flip_o(flips),
      .flip_valid_o(flips_offered_o),
      .flip_ready_i(flip_ready),
      .flips_idle_i(flips_idle),
      .flags_o(flags),
      .uncorr_rows_o(uncorr_rows_o),
      .overrun_o(overrun_o),
      .dec_active_o(dec_active_o),
      // The period start and the block results are for the monitor and the aligner, which
      // are not built at this size
      // verilator lint_off PINCONNECTEMPTY
      .period_start_o(),
      .result_valid_o(),
      .result_failed_o(),
      .block_decoded_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // No RS decoder at this size
  dsn_window_memory #(
      .CFG(CFG),
      .rx_word_t(word_t),
      .dep_word_t(dep_t),
      .flip_t(flip_item_t)
  ) u_window_memory (
      .clk(clk),
      .rst_n(rst_n),
      .latency_i(latency_i),
      .word_i(word),
      .arrival_ahead_i(word_valid_ahead_i),
      .dep_o(dep),
      .sc_flip_i(flips),
      .sc_flip_valid_i(flips_offered_o),
      .sc_flip_ready_o(flip_ready),
      .rs_flip_i('0),
      .rs_flip_valid_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      .rs_flip_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .sc_flips_idle_o(flips_idle),
      .flip_count_o(flip_count_o),
      .early_o(early_o)
  );

  always_comb begin
    for (int unsigned flip = 0; flip < FLIPS; flip++) begin
      flip_valid_o[flip] = flips[flip].valid;
      flip_addr_o[flip]  = flips[flip].addr;
      flip_bit_o[flip]   = flips[flip].bit_index;
    end
  end

  assign flips_taken_o         = flips_offered_o && flip_ready;
  assign client_valid_o        = dep.valid;
  assign client_data_o         = dep.data;
  assign client_index_o        = dep.word_index;
  assign client_frame_o        = dep.frame_index;
  assign client_mf_locked_o    = dep.mf_locked;
  assign client_mode_o         = dep.mode;
  assign client_mode_unknown_o = dep.mode_unknown;
  assign client_early_o        = dep.early;
  assign complete_valid_o      = complete.valid;
  assign complete_block_o      = complete.block;
  assign flags_valid_o         = flags.valid;
  assign flags_block_o         = flags.block;
  assign flags_protected_o     = flags.protected_block;
  assign bad_row_o             = flags.bad_row;

endmodule
