// Types and tables of the staircase decode core
package dsn_sched_pkg;

  import dsn_fec_pkg::*;

  // Store geometry
  localparam int unsigned SLOTS = 5;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned GROUPS = 32;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned TAGS = 1 << BLOCK_TAG_W;
  localparam int unsigned UPD_PORTS = upd_ports(DSN_CFG);

  // Time
  localparam int unsigned CYCLE_W = 16;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // Store flags settle one cycle after the last write
  localparam int unsigned SETTLE = 1;

  // The scheduler registers the aligner's word on the way in, so its period times run this
  // many cycles behind the line. Issue stops as much earlier to keep s + T_ISSUE.
  localparam int unsigned WORD_DELAY = 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BLOCK_TAG_W-1:0] tag_t;

  // One XOR update of a store entry inside a lane
  typedef struct packed {
    logic               valid;
    slot_t              slot;
    logic [GROUP_W-1:0] entry;
    logic [STATE_W-1:0] value;
  } store_upd_t;

  // State of one bit at a component position, for any configuration. The state holds S1, S3
  // and so on from bit 0 up, then P0 and P1.
  function automatic logic [STATE_W-1:0] position_state(dsn_cfg_t cfg, int unsigned position);
    logic [STATE_W-1:0] state;
    int unsigned degree;
    int unsigned order;
    int unsigned exponent;
    logic [9:0] element;
    degree = cfg.field_degree;
    order  = (1 << degree) - 1;
    state  = '0;
    if (position < bch_len(cfg)) begin
      exponent = bch_len(cfg) - 1 - position;
      for (int unsigned i = 0; i < cfg.t; i++) begin
        if (degree == 10) begin
          element = dsn_gf_tables_pkg::GF10_ALOG[((2*i+1)*exponent)%order];
        end else begin
          element = 10'(dsn_gf_tables_pkg::GF5_ALOG[((2*i+1)*exponent)%order]);
        end
        for (int unsigned b = 0; b < 10; b++) begin
          if (b < degree) state[i*degree+b] = element[b];
        end
      end
    end
    if (position < cfg.block_size || position == bch_len(cfg)) begin
      state[syn_width(cfg)] = 1'b1;
    end else begin
      state[syn_width(cfg)+1] = 1'b1;
    end
    return state;
  endfunction

  // Slot after and before, modulo five
  function automatic slot_t slot_next(slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + slot_t'(32'd1);
  endfunction

endpackage
