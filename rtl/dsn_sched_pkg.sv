// Types and tables of the staircase decode core
package dsn_sched_pkg;

  import dsn_fec_pkg::*;

  // Store geometry
  localparam int unsigned SLOTS = 5;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned GROUPS = 32;
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned COMPS = LANES * GROUPS;
  localparam int unsigned COMP_W = 9;
  localparam int unsigned TAGS = 1 << BLOCK_TAG_W;
  localparam int unsigned UPD_PORTS = 4;
  localparam int unsigned FLIPS_PER_COMP = BCH_T;
  localparam int unsigned GROUP_FLIPS = LANES * FLIPS_PER_COMP;

  // Time
  localparam int unsigned CYCLE_W = 16;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // Store flags settle one cycle after the last write
  localparam int unsigned SETTLE = 1;
  // Row flags are started this many cycles before a departure
  localparam int unsigned FLAGS_LEAD = 6;
  // Cycles in a row without an arriving word after which the line is stopped
  localparam int unsigned T_STOP = 256;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BLOCK_TAG_W-1:0] tag_t;

  // One XOR update of a store entry inside a lane
  typedef struct packed {
    logic               valid;
    slot_t              slot;
    logic [GROUP_W-1:0] entry;
    logic [STATE_W-1:0] value;
  } store_upd_t;

  // Decoded group as the result stage passes it on
  typedef struct packed {
    logic                                                 valid;
    slot_t                                                slot;           // set j
    slot_t                                                prev_slot;      // set j-1
    slot_t                                                next_slot;      // set j+1
    logic                                                 has_prev;
    logic                                                 has_next;
    tag_t                                                 tag;            // block j
    logic [GROUP_W-1:0]                                   group;
    logic [LANES-1:0]                                     accepted;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0]                 flip_valid;
    logic [LANES-1:0][FLIPS_PER_COMP-1:0][COMP_POS_W-1:0] flip_position;
  } group_result_t;

  // Issue context that travels beside the decoders
  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    slot_t                prev_slot;
    slot_t                next_slot;
    logic                 has_prev;
    logic                 has_next;
    tag_t                 tag;
    logic [GROUP_W-1:0]   group;
    logic                 col_ok;     // flips may land in block j-1
    logic                 row_ok;     // flips may land in block j
    logic                 veto_prev;  // crossing veto into set j-1
    logic                 veto_next;  // crossing veto into set j+1
    logic [DEC_TAG_W-1:0] dec_tag;
  } issue_ctx_t;

  // State of one bit at a component position (0 to 1019)
  function automatic logic [STATE_W-1:0] position_state(int unsigned position);
    logic [STATE_W-1:0] state;
    int unsigned exponent;
    state = '0;
    if (position < 1018) begin
      exponent = 1017 - position;
      state[9:0] = dsn_gf_tables_pkg::GF10_ALOG[exponent%1023];
      state[19:10] = dsn_gf_tables_pkg::GF10_ALOG[(3*exponent)%1023];
      state[29:20] = dsn_gf_tables_pkg::GF10_ALOG[(5*exponent)%1023];
    end
    if (position < BLOCK_SIZE || position == 1018) begin
      state[30] = 1'b1;
    end else begin
      state[31] = 1'b1;
    end
    return state;
  endfunction

  // Crossing delta into set j+1 of a row-half flip of component c
  function automatic logic [COMPS-1:0][STATE_W-1:0] row_delta_table();
    logic [COMPS-1:0][STATE_W-1:0] table_out;
    for (int unsigned c = 0; c < COMPS; c++) begin
      table_out[c] = (c < BLOCK_SIZE) ? position_state(c) : '0;
    end
    return table_out;
  endfunction

  // Crossing delta into set j-1 of a column-half flip of component c
  function automatic logic [COMPS-1:0][STATE_W-1:0] col_delta_table();
    logic [COMPS-1:0][STATE_W-1:0] table_out;
    for (int unsigned c = 0; c < COMPS; c++) begin
      table_out[c] = (c < BLOCK_SIZE) ? position_state(BLOCK_SIZE + c) : '0;
    end
    return table_out;
  endfunction

  // Slot after and before, modulo five
  function automatic slot_t slot_next(slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + slot_t'(32'd1);
  endfunction

endpackage
