// Types shared by the staircase encoder and the arrival unit
package dsn_sc_seg_pkg;

  localparam int unsigned SC_SEGMENTS = 3;
  localparam int unsigned SC_LANES = dsn_fec_pkg::WORD_W / dsn_fec_pkg::SLOT_PARITY_BITS;
  localparam int unsigned SC_SYN_W = 30;
  localparam int unsigned SC_COLUMN_W = SC_SYN_W + 1;
  localparam int unsigned SC_SLOT_W = 8;
  localparam int unsigned SC_BLOCK_NUM_W = 7;
  localparam int unsigned SC_ROW_W = dsn_fec_pkg::BLOCK_ROW_W;
  localparam int unsigned SC_SLOT_IN_ROW_W = 6;
  localparam int unsigned SC_LANE_W = 4;
  localparam int unsigned SC_LANE_DEPTH = dsn_fec_pkg::SLOTS_PER_ROW / SC_LANES;
  localparam int unsigned SC_LANE_DEPTH_W = 2;

  typedef logic [SC_SYN_W-1:0] syn_t;

  // Column entry: S1, S3, S5 from bit 0 up, then the column parity
  typedef logic [SC_COLUMN_W-1:0] column_t;

  // Information bits of one slot inside a word
  typedef struct packed {
    logic                      valid;
    logic                      first;   // holds column 0
    logic                      last;    // holds column 477
    logic [SC_SLOT_W-1:0]      slot;    // slot in the frame
    logic [SC_ROW_W-1:0]       row;
    logic [SC_BLOCK_NUM_W-1:0] block;   // block number in the multiframe
    logic                      parity;  // XOR of the bits
    syn_t                      syn;     // row-half syndromes of the bits
    syn_t                      weight;  // column-half syndromes of one bit of this row
  } segment_t;

  // Parity bits of one slot, one 32-bit lane of a word
  typedef struct packed {
    logic                      valid;
    logic [SC_SLOT_W-1:0]      slot;
    logic [SC_ROW_W-1:0]       row;
    logic [SC_BLOCK_NUM_W-1:0] block;
    logic [1:0]                check;   // row bits 509 and 508
    logic                      parity;  // XOR of row bits 478 to 507
    syn_t                      syn;     // row-half syndromes of row bits 478 to 507
    syn_t                      weight;
  } lane_t;

  // Frame slot to its lane in the parity region and its place in that lane. Each
  // function needs only some bits of the slot.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SC_LANE_W-1:0] slot_lane(logic [SC_SLOT_W-1:0] slot);
    logic [1:0] frame_row;
    frame_row = slot[SC_SLOT_W-1-:2];
    return slot[SC_LANE_W-1:0] + {2'd3 - frame_row, 2'b00};
  endfunction

  function automatic logic [SC_LANE_DEPTH_W-1:0] slot_depth(logic [SC_SLOT_W-1:0] slot);
    return slot[SC_SLOT_IN_ROW_W-1-:SC_LANE_DEPTH_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
