// Shared definitions of the FEC subsystem
package dsn_fec_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned block_size;      // rows and columns of a staircase block
    int unsigned field_degree;    // m of GF(2^m) for the component code
    int unsigned t;               // correctable errors per component
    int unsigned lanes;           // component decoders, also store lanes
    int unsigned word_width;      // bits of a line word
    int unsigned frame_rows;      // rows of a frame
    int unsigned row_slots;       // block rows (slots) in a frame row
    int unsigned mf_frames;       // frames of a multiframe
    int unsigned word_gap;        // fewest cycles from one valid word to the next
    int unsigned line_lanes;      // receive line lanes in four-lane mode
    int unsigned skew_limit;      // lane words between the earliest and the latest lane
    bit          rs_enable;       // RS(255,239) codec built in
    bit          err_ins_enable;  // transmit error inserter built in
  } dsn_cfg_t;

  localparam dsn_cfg_t DSN_CFG_FULL = '{
      block_size: 510,
      field_degree: 10,
      t: 3,
      lanes: 16,
      word_width: 512,
      frame_rows: 4,
      row_slots: 64,
      mf_frames: 255,
      word_gap: 1,
      line_lanes: 4,
      skew_limit: 64,
      rs_enable: 1'b1,
      err_ins_enable: 1'b1
  };

  localparam dsn_cfg_t DSN_CFG_LITE = '{
      block_size: 510,
      field_degree: 10,
      t: 3,
      lanes: 16,
      word_width: 512,
      frame_rows: 4,
      row_slots: 64,
      mf_frames: 255,
      word_gap: 1,
      line_lanes: 4,
      skew_limit: 64,
      rs_enable: 1'b0,
      err_ins_enable: 1'b0
  };

  // Small staircase core for the formal proofs
  localparam dsn_cfg_t DSN_CFG_FORMAL = '{
      block_size: 16,
      field_degree: 5,
      t: 2,
      lanes: 4,
      word_width: 16,
      frame_rows: 16,
      row_slots: 1,
      mf_frames: 8,
      word_gap: 8,
      line_lanes: 4,
      skew_limit: 4,
      rs_enable: 1'b0,
      err_ins_enable: 1'b0
  };

`ifdef DSN_LITE
  localparam dsn_cfg_t DSN_CFG = DSN_CFG_LITE;
`else
  localparam dsn_cfg_t DSN_CFG = DSN_CFG_FULL;
`endif

  // Derived code sizes. Each reads only some fields of the struct.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned comp_len(dsn_cfg_t cfg);
    return 2 * cfg.block_size;
  endfunction

  function automatic int unsigned bch_len(dsn_cfg_t cfg);
    return 2 * cfg.block_size - 2;
  endfunction

  function automatic int unsigned syn_width(dsn_cfg_t cfg);
    return cfg.field_degree * cfg.t;
  endfunction

  function automatic int unsigned state_width(dsn_cfg_t cfg);
    return cfg.field_degree * cfg.t + 2;
  endfunction

  function automatic int unsigned row_info_bits(dsn_cfg_t cfg);
    return cfg.block_size - state_width(cfg);
  endfunction

  function automatic int unsigned groups_per_set(dsn_cfg_t cfg);
    return (cfg.block_size + cfg.lanes - 1) / cfg.lanes;
  endfunction

  // Line layout. Frame rows hold row_slots block rows each, and a row slot keeps its
  // information bits ahead of its parity in the row, so slot s of a frame row has information
  // bits s * info .. s * info + info - 1 and parity bits after every slot's information.
  function automatic int unsigned frame_slots(dsn_cfg_t cfg);
    return cfg.frame_rows * cfg.row_slots;
  endfunction

  function automatic int unsigned frame_words(dsn_cfg_t cfg);
    return frame_slots(cfg) * cfg.block_size / cfg.word_width;
  endfunction

  function automatic int unsigned mf_blocks(dsn_cfg_t cfg);
    return cfg.mf_frames * frame_slots(cfg) / cfg.block_size;
  endfunction

  function automatic int unsigned block_words(dsn_cfg_t cfg);
    return cfg.block_size * cfg.block_size / cfg.word_width;
  endfunction

  // Frame bit of bit `column` of frame slot `slot`. Row slots are a power of two, so the
  // divide and remainder are a shift and a mask.
  function automatic int unsigned slot_bit_place(dsn_cfg_t cfg, int unsigned slot,
                                                 int unsigned column);
    int unsigned frame_row;
    int unsigned slot_in_row;
    int unsigned row_bits;
    frame_row   = slot >> $clog2(cfg.row_slots);
    slot_in_row = slot & (cfg.row_slots - 1);
    row_bits    = cfg.row_slots * cfg.block_size;
    if (column < row_info_bits(cfg)) begin
      return frame_row * row_bits + slot_in_row * row_info_bits(cfg) + column;
    end
    return frame_row * row_bits + cfg.row_slots * row_info_bits(
        cfg
    ) + slot_in_row * state_width(
        cfg
    ) + column - row_info_bits(
        cfg
    );
  endfunction

  // Multiframe word that holds row 0 of block b, with the first block of the next
  // multiframe as b = mf_blocks
  function automatic int unsigned block_start_word(dsn_cfg_t cfg, int unsigned block);
    int unsigned slot;
    slot = block * cfg.block_size;
    return slot / frame_slots(
        cfg
    ) * frame_words(
        cfg
    ) + slot_bit_place(
        cfg, slot % frame_slots(cfg), 0
    ) / cfg.word_width;
  endfunction

  // Frames whose first word address the scheduler keeps, enough for a window and a block on
  // either side
  function automatic int unsigned frame_bases(dsn_cfg_t cfg);
    return (cfg.mf_frames < 16) ? cfg.mf_frames : 16;
  endfunction

  // Window schedule, in cycles. A period is shortest at word_gap cycles a word, and the
  // margins behind T_SCHED and T_ISSUE cover the decoder and router pipelines, which do
  // not scale with the block.
  function automatic int unsigned period_min(dsn_cfg_t cfg);
    int unsigned shortest;
    shortest = block_start_word(cfg, 1) - block_start_word(cfg, 0);
    for (int unsigned block = 1; block < mf_blocks(cfg); block++) begin
      if (block_start_word(cfg, block + 1) - block_start_word(cfg, block) < shortest) begin
        shortest = block_start_word(cfg, block + 1) - block_start_word(cfg, block);
      end
    end
    return shortest * cfg.word_gap;
  endfunction

  function automatic int unsigned t_sched(dsn_cfg_t cfg);
    return period_min(cfg) - 8;
  endfunction

  function automatic int unsigned t_issue(dsn_cfg_t cfg);
    return t_sched(cfg) - 40;
  endfunction

  function automatic int unsigned c_wait(dsn_cfg_t cfg);
    return 3 * groups_per_set(cfg);
  endfunction

  function automatic int unsigned c_late(dsn_cfg_t cfg);
    return 2 * groups_per_set(cfg);
  endfunction

  function automatic int unsigned g_max(dsn_cfg_t cfg);
    return 12 * groups_per_set(cfg);
  endfunction

  function automatic int unsigned f_lead(dsn_cfg_t cfg);
    return 6;
  endfunction

  function automatic int unsigned t_stop(dsn_cfg_t cfg);
    return 1 << $clog2(period_min(cfg) / 2);
  endfunction

  function automatic int unsigned latency_default(dsn_cfg_t cfg);
    return 5 * block_words(cfg) * cfg.word_gap + 1;
  endfunction

  function automatic int unsigned latency_min(dsn_cfg_t cfg);
    return 1 << $clog2(2 * period_min(cfg));
  endfunction

  function automatic int unsigned latency_width(dsn_cfg_t cfg);
    return $clog2(latency_default(cfg)) + 1;
  endfunction

  function automatic int unsigned win_rows(dsn_cfg_t cfg);
    return (2 * block_words(cfg) < 256) ? 2 * block_words(cfg) : 256;
  endfunction

  function automatic int unsigned win_words(dsn_cfg_t cfg);
    return (5 * block_words(cfg) + win_rows(cfg) - 1) / win_rows(cfg) * win_rows(cfg);
  endfunction

  // Queues of the decode core
  function automatic int unsigned upd_ports(dsn_cfg_t cfg);
    return 4;
  endfunction

  function automatic int unsigned near_depth(dsn_cfg_t cfg);
    return 16;
  endfunction

  // A lane of the arriving set has groups_per_set targets. The full size keeps a place for
  // each of its 32, and the formal size takes 16, the least that the queue accepts.
  function automatic int unsigned arriving_depth(dsn_cfg_t cfg);
    return (groups_per_set(cfg) > 16) ? 32 : 16;
  endfunction

  function automatic int unsigned outstanding(dsn_cfg_t cfg);
    return 32;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Exponent of the field element that marks component position p
  function automatic int unsigned position_exponent(dsn_cfg_t cfg, int unsigned position);
    return bch_len(cfg) - 1 - position;
  endfunction

  // Line and frame geometry
  localparam int unsigned WORD_W = 512;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned FRAME_ROWS = 4;
  localparam int unsigned ROW_BYTES = 4080;
  localparam int unsigned ROW_BITS = ROW_BYTES * 8;
  localparam int unsigned FRAME_BITS = FRAME_ROWS * ROW_BITS;
  localparam int unsigned FRAME_WORDS = FRAME_BITS / WORD_W;
  localparam int unsigned OH_BYTES = 16;
  localparam int unsigned INFO_BYTES = 3824;
  localparam int unsigned INFO_BITS = INFO_BYTES * 8;
  localparam int unsigned PARITY_BYTES = ROW_BYTES - INFO_BYTES;
  localparam int unsigned PAYLOAD_WORDS = 238;
  localparam int unsigned MF_FRAMES = 255;
  localparam int unsigned SLOTS_PER_ROW = 64;
  localparam int unsigned SLOTS_PER_FRAME = SLOTS_PER_ROW * FRAME_ROWS;
  localparam int unsigned SLOT_INFO_BITS = 478;
  localparam int unsigned SLOT_PARITY_BITS = 32;
  localparam int unsigned BLOCKS_PER_MF = 128;

  localparam int unsigned WORD_INDEX_W = $clog2(FRAME_WORDS);
  localparam int unsigned FRAME_INDEX_W = $clog2(MF_FRAMES);
  // Count of frame starts into the window, mod 256. Unlike the MFAS it never repeats within
  // the window when a realignment or a far-end restart starts a new MFAS sequence.
  localparam int unsigned FRAME_TAG_W = 8;
  localparam int unsigned BLOCK_ROW_W = 9;

  // Frame alignment word, row 0 bytes 0 to 5
  localparam int unsigned FAS_BITS = 48;
  localparam logic [FAS_BITS-1:0] FAS_VALUE = 48'h28_28_28_F6_F6_F6;

  // Overhead byte places in a frame row
  localparam int unsigned OH_MFAS_BYTE = 6;
  localparam int unsigned OH_MODE_BYTE = 7;
  localparam int unsigned OH_COUNT_BYTE = 8;

  // Four-lane receive line. Lane k carries bits 128k to 128k + 127 of every line word, and
  // a lane frame is one lane word from each of the 255 words of a frame.
  localparam int unsigned LINE_LANES = DSN_CFG.line_lanes;
  localparam int unsigned LANE_WORD_W = WORD_W / LINE_LANES;
  localparam int unsigned LANE_ID_W = $clog2(LINE_LANES);
  localparam int unsigned LANE_FRAME_WORDS = FRAME_WORDS;
  localparam int unsigned LANE_POS_W = $clog2(LANE_FRAME_WORDS);
  localparam int unsigned SKEW_LIMIT = DSN_CFG.skew_limit;
  localparam int unsigned SKEW_W = 8;

  // Lane marks by frame row: the FAS in clear for row 0, and for rows 1 to 3 the lane
  // alignment word in overhead bytes 0 to 5, which is scrambled. LANE_IMAGE is what the
  // line carries (the word xor the scrambler at its place) and LANE_MFAS_KEY the scrambler
  // over byte 6, which holds the MFAS or its copy. The images were chosen, and the words
  // and keys computed, by dv/scripts/lane_images.py.
  localparam logic [FRAME_ROWS-1:0][FAS_BITS-1:0] LANE_IMAGE = {
    48'h4563_A960_7D9B, 48'h9BB5_FA23_C77F, 48'hB7D2_D3B7_3BDF, FAS_VALUE
  };
  localparam logic [FRAME_ROWS-1:0][FAS_BITS-1:0] LANE_ALIGN_WORD = {
    48'h5394_4006_A481, 48'h5E4D_39B4_8CA6, 48'h821E_F2D7_A778, FAS_VALUE
  };
  localparam logic [FRAME_ROWS-1:0][7:0] LANE_MFAS_KEY = {8'h2B, 8'h82, 8'h20, 8'h00};

  // Row r's overhead is lane word ROW_BITS * r / 512 of logical lane (4 - r) mod 4
  function automatic logic [LANE_ID_W-1:0] row_lane(int unsigned row);
    return LANE_ID_W'((LINE_LANES - row) % LINE_LANES);
  endfunction

  function automatic logic [LANE_POS_W-1:0] row_mark_position(int unsigned row);
    return LANE_POS_W'(ROW_BITS * row / WORD_W);
  endfunction

  // Receive delay of the deskew unit in four-lane mode: lane aligner 5 cycles, lane FIFO
  // and reassembly 2
  localparam int unsigned D_DESKEW = 7;

  // FEC modes on the line and in the registers
  typedef enum logic {
    MODE_STAIRCASE = 1'b0,
    MODE_RS        = 1'b1
  } fec_mode_e;

  localparam logic [7:0] OH_MODE_STAIRCASE = 8'h00;
  localparam logic [7:0] OH_MODE_RS = 8'hFF;

  // Receive window memory
  localparam int unsigned WIN_BANKS = 10;
  localparam int unsigned WIN_ROWS = 256;
  localparam int unsigned WIN_WORDS = WIN_BANKS * WIN_ROWS;
  localparam int unsigned WIN_ADDR_W = $clog2(WIN_WORDS);
  localparam int unsigned LATENCY_W = latency_width(DSN_CFG);
  localparam int unsigned LATENCY_DEFAULT = latency_default(DSN_CFG);
  localparam int unsigned LATENCY_MIN = latency_min(DSN_CFG);

  // Receive delay outside the window: aligner D_ALIGN cycles, deframer 5
  localparam int unsigned D_ALIGN = 7;
  localparam int unsigned D_RX = D_ALIGN + 5;

  // Window schedule
  localparam int unsigned T_SCHED = t_sched(DSN_CFG);
  localparam int unsigned T_ISSUE = t_issue(DSN_CFG);
  localparam int unsigned C_WAIT = c_wait(DSN_CFG);
  localparam int unsigned C_LATE = c_late(DSN_CFG);
  localparam int unsigned G_MAX = g_max(DSN_CFG);
  localparam int unsigned PASSES_DEFAULT = 4;
  localparam int unsigned VETO_PASSES_DEFAULT = 2;
  localparam int unsigned WORD_BIT_W = $clog2(WORD_W);

  // Client tuser bits
  localparam int unsigned TUSER_W = 4;
  localparam int unsigned TUSER_UNCORRECTABLE = 0;
  localparam int unsigned TUSER_UNPROTECTED = 1;
  localparam int unsigned TUSER_RS_MODE = 2;
  localparam int unsigned TUSER_FRAME_START = 3;

  // Aligned receive word, from the aligner to the decode units
  typedef struct packed {
    logic                     mode_unknown;  // no vote or force since the last flush
    logic                     valid;
    logic [WORD_W-1:0]        data;
    logic [WIN_ADDR_W-1:0]    addr;          // window address, valid words mod 2560
    logic [WORD_INDEX_W-1:0]  word_index;
    logic [FRAME_INDEX_W-1:0] frame_index;   // MFAS of the frame
    logic                     mf_locked;
    fec_mode_e                mode;          // receive mode of the frame
    logic                     flush;         // pulse, may come without valid
  } rx_word_t;

  // Word leaving the window memory, to the deframer
  typedef struct packed {
    logic                     mode_unknown;
    logic                     valid;
    logic [WORD_W-1:0]        data;
    logic [WORD_INDEX_W-1:0]  word_index;
    logic [FRAME_INDEX_W-1:0] frame_index;
    logic                     mf_locked;
    fec_mode_e                mode;
    logic                     early;         // left before its time
  } dep_word_t;

  // Bit-aligned lane word, lane aligner to lane FIFO. position is the lane word's index in
  // the lane frame, 0 at the word that starts with the FAS on logical lane 0.
  typedef struct packed {
    logic                   valid;
    logic [LANE_WORD_W-1:0] data;
    logic [LANE_POS_W-1:0]  position;
  } lane_word_t;

  // Lane aligner state, with the word on the same cycle
  typedef struct packed {
    logic                 in_frame;
    logic                 lof;
    logic [LANE_ID_W-1:0] logical;     // lane number carried, valid in frame
    logic                 slip;        // pulse, confirmed a position other than the one held
    logic                 mfas_valid;  // pulse, with the lane's mark word
    logic [7:0]           mfas;        // descrambled byte 6 of the mark word
  } lane_status_t;

  // Deskew state to the registers. The cause bits are pulses or levels, the register file
  // keeps them until the next lock.
  typedef struct packed {
    logic                                 locked;
    logic [LINE_LANES-1:0]                lane_in_frame;
    logic [LINE_LANES-1:0]                lane_lof;
    logic [LINE_LANES-1:0][LANE_ID_W-1:0] lane_logical;
    logic [LINE_LANES-1:0]                lane_map_valid;
    logic                                 lane_oof;        // a lane left frame while in use
    logic                                 slip;
    logic                                 lane_missing;    // logical lanes not distinct
    logic                                 mfas_mismatch;
    logic                                 skew_over;
    logic                                 lost;            // pulse, the lock dropped
    logic [SKEW_W-1:0]                    skew;
  } deskew_t;

  // Transmit frame word, framer to encoders and back
  typedef struct packed {
    logic                     valid;
    logic [WORD_W-1:0]        data;
    logic [WORD_INDEX_W-1:0]  word_index;
    logic [FRAME_INDEX_W-1:0] frame_index;
    fec_mode_e                mode;         // applied mode of the frame
    logic                     chain_start;  // frame 0 of the first staircase multiframe
  } tx_word_t;

  // Staircase block tag: block number in the multiframe, mod 8
  localparam int unsigned BLOCK_TAG_W = 3;
  localparam int unsigned STATE_W = 32;
  localparam int unsigned BLOCK_SIZE = 510;
  localparam int unsigned ARRIVAL_ROWS = 16;

  // Complete row syndrome of one slot, arrival to store (row half of set j)
  typedef struct packed {
    logic                   valid;
    logic [BLOCK_TAG_W-1:0] block;
    logic [BLOCK_ROW_W-1:0] row;
    logic [STATE_W-1:0]     state;
  } row_syn_t;

  // Column half of set j+1, built from the columns of block j
  typedef struct packed {
    logic                               valid;
    logic [BLOCK_TAG_W-1:0]             block;
    logic [BLOCK_SIZE-1:0][STATE_W-1:0] state;
  } col_load_t;

  // Block fully arrived (last parity of row 509)
  typedef struct packed {
    logic                   valid;
    logic [BLOCK_TAG_W-1:0] block;
  } blk_event_t;

  // Row flags of a frozen block, decode core to deframer
  typedef struct packed {
    logic                   valid;
    logic [BLOCK_TAG_W-1:0] block;
    logic                   protected_block;
    logic [BLOCK_SIZE-1:0]  bad_row;
  } blk_flags_t;

  // RS uncorrectable codewords of one frame row
  typedef struct packed {
    logic                     valid;
    logic [FRAME_INDEX_W-1:0] frame_index;
    logic [FRAME_TAG_W-1:0]   frame_tag;
    logic [1:0]               frame_row;
    logic                     decoded;
    logic [15:0]              uncorrectable;
  } rs_row_flag_t;

  localparam int unsigned FLIP_GROUP = 48;

  // One data flip, by window word address and bit
  typedef struct packed {
    logic                  valid;
    logic [WIN_ADDR_W-1:0] addr;
    logic [WORD_BIT_W-1:0] bit_index;
  } flip_t;

  // Committed flips, by the value the bit held before
  typedef struct packed {
    logic [5:0] ones;
    logic [5:0] zeros;
  } flip_count_t;

  // Component decoder request and response
  localparam int unsigned COMP_POS_W = 11;
  localparam int unsigned DEC_TAG_W = 16;
  localparam int unsigned BCH_SYN_W = 30;
  localparam int unsigned BCH_T = 3;
  localparam int unsigned BCH_LATENCY = 10;

  typedef enum logic [2:0] {
    DEC_ZERO         = 3'd0,
    DEC_CORRECTED    = 3'd1,
    DEC_FAIL_LOCATOR = 3'd2,
    DEC_FAIL_RANGE   = 3'd3,
    DEC_FAIL_CHECK   = 3'd4
  } dec_status_e;

  typedef struct packed {
    logic                 valid;
    logic [DEC_TAG_W-1:0] tag;
    logic [BCH_SYN_W-1:0] syndrome;  // S5, S3, S1 from the top
    logic [1:0]           parity;    // row half, column half
  } bch_req_t;

  typedef struct packed {
    logic                             valid;
    logic [DEC_TAG_W-1:0]             tag;
    dec_status_e                      status;
    logic [BCH_T-1:0]                 flip_valid;
    logic [BCH_T-1:0][COMP_POS_W-1:0] flip_position;
  } bch_resp_t;

  // Register fields to the datapaths, raw, each unit shadows its own
  typedef struct packed {
    logic                 tx_reset;
    logic                 rx_reset;
    logic                 loopback;
    fec_mode_e            tx_mode;
    logic [1:0]           rx_force;
    logic [3:0]           passes;
    logic [3:0]           veto_passes;
    logic [LATENCY_W-1:0] latency;
    logic [19:0]          sd_threshold;
    logic [7:0]           sd_frames;
    logic [15:0]          errins_rate;
    logic                 errins_enable;
    logic                 four_lane;
  } dsn_ctrl_t;

  // Events and levels from the datapaths to the monitor
  typedef struct packed {
    logic        in_frame;
    logic        lof;
    logic        mf_locked;
    fec_mode_e   rx_mode;
    fec_mode_e   tx_announced;
    fec_mode_e   tx_applied;
    logic        oof_event;
    logic        lof_event;
    logic        mf_lost_event;
    logic        rx_mode_event;
    logic        frame_event;     // frame start at the window input
    logic        flush_event;     // window flush at the window input
    logic        period_event;    // decode period start, from the scheduler
    logic [5:0]  sc_flips;        // staircase flips handed to the window memory
    logic [5:0]  rs_flips;        // RS corrections handed to the window memory
    flip_count_t flips;           // committed data flips
    logic [9:0]  uncorr_rows;     // rows flagged at a freeze
    logic [4:0]  uncorr_cw;       // RS codewords found uncorrectable
    logic        overrun_event;
    logic        early_event;
    logic        fill_event;      // one fill word sent
    logic        tx_frame_event;
    logic        dec_active;      // decoder clocks enabled this cycle
    logic        four_lane;       // lane mode in use
    deskew_t     deskew;
  } dsn_event_t;

  // APB4 completer
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_resp_t;

endpackage
