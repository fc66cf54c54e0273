// Staircase decode core at the formal size, with the port types of that size
module dsn_sc_decode_core_formal
  import dsn_fec_pkg::*;
#(
    localparam dsn_cfg_t CFG = DSN_CFG_FORMAL,
    localparam int unsigned BLOCK = CFG.block_size,
    localparam int unsigned STATE_BITS = state_width(CFG),
    localparam int unsigned ROW_W = $clog2(BLOCK),
    localparam int unsigned WORD_BITS = CFG.word_width,
    localparam int unsigned ADDR_W = $clog2(win_words(CFG)),
    localparam int unsigned INDEX_W = $clog2(frame_words(CFG)),
    localparam int unsigned FRAME_W = $clog2(CFG.mf_frames),
    localparam int unsigned FLIPS = CFG.lanes * CFG.t,
    localparam int unsigned LAT_W = latency_width(CFG)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                test_mode_i,
    input  logic                                                word_valid_i,
    input  logic      [      ADDR_W-1:0]                        word_addr_i,
    input  logic      [     INDEX_W-1:0]                        word_index_i,
    input  logic      [     FRAME_W-1:0]                        frame_index_i,
    input  logic                                                mf_locked_i,
    input  fec_mode_e                                           mode_i,
    input  logic                                                mode_unknown_i,
    input  logic                                                flush_i,
    input  logic      [ARRIVAL_ROWS-1:0]                        row_valid_i,
    input  logic      [ARRIVAL_ROWS-1:0][                  2:0] row_block_i,
    input  logic      [ARRIVAL_ROWS-1:0][            ROW_W-1:0] row_index_i,
    input  logic      [ARRIVAL_ROWS-1:0][       STATE_BITS-1:0] row_state_i,
    input  logic                                                col_valid_i,
    input  logic      [             2:0]                        col_block_i,
    input  logic      [       BLOCK-1:0][       STATE_BITS-1:0] col_state_i,
    input  logic                                                complete_valid_i,
    input  logic      [             2:0]                        complete_block_i,
    input  logic      [       LAT_W-1:0]                        latency_i,
    input  logic      [             3:0]                        passes_i,
    input  logic      [             3:0]                        veto_passes_i,
    output logic      [       FLIPS-1:0]                        flip_valid_o,
    output logic      [       FLIPS-1:0][           ADDR_W-1:0] flip_addr_o,
    output logic      [       FLIPS-1:0][$clog2(WORD_BITS)-1:0] flip_bit_o,
    output logic                                                flips_offered_o,
    input  logic                                                flip_ready_i,
    input  logic                                                flips_idle_i,
    output logic                                                flags_valid_o,
    output logic      [             2:0]                        flags_block_o,
    output logic                                                flags_protected_o,
    output logic      [       BLOCK-1:0]                        bad_row_o,
    output logic      [             9:0]                        uncorr_rows_o,
    output logic                                                overrun_o,
    output logic                                                dec_active_o
);

  // Port types of this size
  typedef dsn_formal_pkg::rx_word_t word_t;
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

  always_comb begin
    word              = '0;
    word.mode_unknown = mode_unknown_i;
    word.valid        = word_valid_i;
    word.addr         = word_addr_i;
    word.word_index   = word_index_i;
    word.frame_index  = frame_index_i;
    word.mf_locked    = mf_locked_i;
    word.mode         = mode_i;
    word.flush        = flush_i;
    for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
      rows[index].valid = row_valid_i[index];
      rows[index].block = row_block_i[index];
      rows[index].row   = row_index_i[index];
      rows[index].state = row_state_i[index];
    end
    col.valid      = col_valid_i;
    col.block      = col_block_i;
    col.state      = col_state_i;
    complete.valid = complete_valid_i;
    complete.block = complete_block_i;
  end

  dsn_sc_decode_core #(
      .CFG(CFG),
      .rx_word_t(word_t),
      .flip_t(flip_item_t),
      .row_syn_t(row_t),
      .col_load_t(col_t),
      .blk_event_t(event_t),
      .blk_flags_t(flags_t)
  ) u_core (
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
      .flip_ready_i(flip_ready_i),
      .flips_idle_i(flips_idle_i),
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

  always_comb begin
    for (int unsigned flip = 0; flip < FLIPS; flip++) begin
      flip_valid_o[flip] = flips[flip].valid;
      flip_addr_o[flip]  = flips[flip].addr;
      flip_bit_o[flip]   = flips[flip].bit_index;
    end
  end

  assign flags_valid_o     = flags.valid;
  assign flags_block_o     = flags.block;
  assign flags_protected_o = flags.protected_block;
  assign bad_row_o         = flags.bad_row;

endmodule
