// RS(255,239) codec types and field arithmetic
package dsn_rs_pkg;

  import dsn_fec_pkg::*;
  import dsn_rs_tables_pkg::*;

  // The encoder alone leaves the decoder sizes unused
  // verilator lint_off UNUSEDPARAM

  // Code and interleave sizes
  localparam int unsigned SYMBOL_W = 8;
  localparam int unsigned RS_N = 255;
  localparam int unsigned RS_K = 239;
  localparam int unsigned RS_PARITY = RS_N - RS_K;
  localparam int unsigned RS_T = RS_PARITY / 2;
  localparam int unsigned CODEWORDS = 16;
  localparam int unsigned SYMBOLS_PER_WORD = WORD_BYTES / CODEWORDS;
  localparam int unsigned FRAME_ROW_W = 2;
  localparam int unsigned QUARTER_W = 2;
  localparam int unsigned ERROR_COUNT_W = $clog2(RS_T + 1);

  // Chien positions per cycle, 255 = 5 x 51
  localparam int unsigned CHIEN_POSITIONS = 5;
  localparam int unsigned CHIEN_STEPS = RS_N / CHIEN_POSITIONS;

  // Flip group towards the window memory
  localparam int unsigned FIX_FLIPS = FLIP_GROUP;
  localparam int unsigned FIX_SYMBOLS = FIX_FLIPS / SYMBOL_W;

  // Counts for the monitor
  localparam int unsigned CORRECTED_COUNT_W = $clog2(CODEWORDS * RS_T + 1);
  localparam int unsigned CODEWORD_COUNT_W = $clog2(CODEWORDS + 1);

  // verilator lint_on UNUSEDPARAM

  typedef logic [SYMBOL_W-1:0] symbol_t;
  typedef logic [CODEWORDS-1:0][RS_PARITY-1:0][SYMBOL_W-1:0] syndrome_set_t;

  // Row context carried from syndromes to corrections
  typedef struct packed {
    logic [WIN_ADDR_W-1:0]    base_addr;
    logic [FRAME_INDEX_W-1:0] frame_index;
    logic [FRAME_TAG_W-1:0]   frame_tag;
    logic [FRAME_ROW_W-1:0]   frame_row;
  } rs_row_info_t;

  // Quarter of the first word that holds symbol 0 of frame row r
  function automatic logic [QUARTER_W-1:0] row_phase(logic [FRAME_ROW_W-1:0] frame_row);
    return -frame_row;
  endfunction

  function automatic symbol_t alpha_pow(int unsigned power);
    return RS_EXP[power%RS_N];
  endfunction

  // General product, shift and reduce
  function automatic symbol_t gf_mul(symbol_t a, symbol_t b);
    symbol_t product;
    symbol_t multiple;
    product  = '0;
    multiple = a;
    for (int unsigned i = 0; i < SYMBOL_W; i++) begin
      if (b[i]) product ^= multiple;
      multiple = {multiple[SYMBOL_W-2:0], 1'b0} ^ (multiple[SYMBOL_W-1] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

endpackage
