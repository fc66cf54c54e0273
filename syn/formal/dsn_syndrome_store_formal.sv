// Syndrome store at the formal size, for layout alone
module dsn_syndrome_store_formal #(
    localparam dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned SLOTS = dsn_sched_pkg::SLOTS,
    localparam int unsigned TAGS = dsn_sched_pkg::TAGS,
    localparam int unsigned UPD_PORTS = dsn_sched_pkg::UPD_PORTS,
    localparam int unsigned GROUP_W = dsn_formal_pkg::GROUP_W,
    localparam int unsigned STATE_W = dsn_formal_pkg::STATE_W
) (
    input logic clk,
    // The unit's assertions sample the reset through disable iff.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic test_mode_i,
    input dsn_formal_pkg::row_syn_t [dsn_fec_pkg::ARRIVAL_ROWS-1:0] row_syn_i,
    input dsn_sched_pkg::slot_t [TAGS-1:0] tag_slot_i,
    input logic [TAGS-1:0] tag_mapped_i,
    input dsn_formal_pkg::col_load_t col_load_i,
    input logic col_valid_i,
    input dsn_sched_pkg::slot_t col_slot_i,
    input logic clear_valid_i,
    input dsn_sched_pkg::slot_t clear_slot_i,
    input dsn_formal_pkg::store_upd_t [LANES-1:0] own_i,
    input logic [LANES-1:0] fail_i,
    input dsn_formal_pkg::store_upd_t [LANES-1:0][UPD_PORTS-1:0] upd_i,
    input dsn_sched_pkg::slot_t arriving_slot_i,
    output logic [LANES-1:0] lane_ready_o,
    input dsn_sched_pkg::slot_t read_slot_i,
    input logic [GROUP_W-1:0] read_entry_i,
    output logic [LANES-1:0][STATE_W-1:0] read_state_o,
    output logic [SLOTS-1:0][GROUPS-1:0] group_nonzero_o,
    output logic [SLOTS-1:0][GROUPS-1:0] group_active_o,
    output logic [SLOTS-1:0][COMPS-1:0] comp_nonzero_o,
    output logic [SLOTS-1:0] slot_busy_o,
    output logic queues_empty_o
);

  dsn_syndrome_store #(
      .CFG(CFG),
      .NEAR_DEPTH(dsn_fec_pkg::near_depth(CFG)),
      .ARRIVING_DEPTH(dsn_fec_pkg::arriving_depth(CFG)),
      .row_syn_t(dsn_formal_pkg::row_syn_t),
      .col_load_t(dsn_formal_pkg::col_load_t),
      .upd_t(dsn_formal_pkg::store_upd_t)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode_i(test_mode_i),
      .row_syn_i(row_syn_i),
      .tag_slot_i(tag_slot_i),
      .tag_mapped_i(tag_mapped_i),
      .col_load_i(col_load_i),
      .col_valid_i(col_valid_i),
      .col_slot_i(col_slot_i),
      .clear_valid_i(clear_valid_i),
      .clear_slot_i(clear_slot_i),
      .own_i(own_i),
      .fail_i(fail_i),
      .upd_i(upd_i),
      .arriving_slot_i(arriving_slot_i),
      .lane_ready_o(lane_ready_o),
      .read_slot_i(read_slot_i),
      .read_entry_i(read_entry_i),
      .read_state_o(read_state_o),
      .group_nonzero_o(group_nonzero_o),
      .group_active_o(group_active_o),
      .comp_nonzero_o(comp_nonzero_o),
      .slot_busy_o(slot_busy_o),
      .queues_empty_o(queues_empty_o)
  );

endmodule
