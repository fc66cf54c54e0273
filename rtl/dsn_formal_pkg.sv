// Port types of the decode core's units and the window memory at the formal size
package dsn_formal_pkg;

  localparam dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL;

  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG);
  localparam int unsigned ROW_W = $clog2(BLOCK);
  localparam int unsigned WORD_W = CFG.word_width;
  localparam int unsigned WORD_BIT_W = $clog2(WORD_W);
  localparam int unsigned ADDR_W = $clog2(dsn_fec_pkg::win_words(CFG));
  localparam int unsigned INDEX_W = $clog2(dsn_fec_pkg::frame_words(CFG));
  localparam int unsigned FRAME_W = $clog2(CFG.mf_frames);
  localparam int unsigned GROUP_W = $clog2(dsn_fec_pkg::groups_per_set(CFG));

  typedef struct packed {
    logic                   mode_unknown;
    logic                   valid;
    logic [WORD_W-1:0]      data;
    logic [ADDR_W-1:0]      addr;
    logic [INDEX_W-1:0]     word_index;
    logic [FRAME_W-1:0]     frame_index;
    logic                   mf_locked;
    dsn_fec_pkg::fec_mode_e mode;
    logic                   flush;
  } rx_word_t;

  typedef struct packed {
    logic                   mode_unknown;
    logic                   valid;
    logic [WORD_W-1:0]      data;
    logic [INDEX_W-1:0]     word_index;
    logic [FRAME_W-1:0]     frame_index;
    logic                   mf_locked;
    dsn_fec_pkg::fec_mode_e mode;
    logic                   early;
  } dep_word_t;

  typedef struct packed {
    logic                  valid;
    logic [ADDR_W-1:0]     addr;
    logic [WORD_BIT_W-1:0] bit_index;
  } flip_t;

  typedef struct packed {
    logic               valid;
    logic [2:0]         block;
    logic [ROW_W-1:0]   row;
    logic [STATE_W-1:0] state;
  } row_syn_t;

  typedef struct packed {
    logic                          valid;
    logic [2:0]                    block;
    logic [BLOCK-1:0][STATE_W-1:0] state;
  } col_load_t;

  typedef struct packed {
    logic       valid;
    logic [2:0] block;
  } blk_event_t;

  typedef struct packed {
    logic             valid;
    logic [2:0]       block;
    logic             protected_block;
    logic [BLOCK-1:0] bad_row;
  } blk_flags_t;

  typedef struct packed {
    logic                 valid;
    dsn_sched_pkg::slot_t slot;
    logic [GROUP_W-1:0]   entry;
    logic [STATE_W-1:0]   value;
  } store_upd_t;

endpackage
