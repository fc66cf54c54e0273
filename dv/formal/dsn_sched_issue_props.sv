// Row side of the block veto: every group that the sequencer issues may flip bits of its own
// block, whatever its inputs do
module dsn_sched_issue_props #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
    // Induction invariants over the set descriptors
    parameter bit INVARIANTS = 1'b0,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned BLOCK_W = $clog2(dsn_fec_pkg::mf_blocks(CFG)),
    localparam int unsigned TAGS = dsn_sched_pkg::TAGS,
    localparam int unsigned SLOTS = dsn_sched_pkg::SLOTS
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input dsn_sched_pkg::cycle_t                          cycle_i,
    input logic                                           period_start_i,
    input dsn_sched_pkg::cycle_t                          period_cycle_i,
    input dsn_sched_pkg::tag_t                            newest_tag_i,
    input logic                                           flush_i,
    input logic                  [      3:0]              passes_i,
    input logic                  [      3:0]              veto_passes_i,
    input logic                  [ TAGS-1:0]              rec_valid_i,
    input logic                  [ TAGS-1:0][BLOCK_W-1:0] rec_block_i,
    input logic                  [ TAGS-1:0]              rec_protected_i,
    input logic                  [ TAGS-1:0]              rec_sound_i,
    input logic                  [ TAGS-1:0]              rec_chain_i,
    input logic                  [ TAGS-1:0]              rec_frozen_i,
    input logic                  [ TAGS-1:0]              rec_complete_i,
    input dsn_sched_pkg::cycle_t [ TAGS-1:0]              rec_complete_cycle_i,
    input logic                  [ TAGS-1:0]              rec_loaded_i,
    input dsn_sched_pkg::slot_t  [ TAGS-1:0]              tag_slot_i,
    input logic                  [ TAGS-1:0]              tag_mapped_i,
    input logic                  [SLOTS-1:0][ GROUPS-1:0] group_nonzero_i,
    input logic                  [SLOTS-1:0][ GROUPS-1:0] group_active_i,
    input logic                  [SLOTS-1:0]              slot_busy_i,
    input logic                                           own_done_i,
    input dsn_sched_pkg::slot_t                           own_slot_i,
    input logic                                           route_done_i,
    input dsn_sched_pkg::slot_t                           route_prev_i,
    input dsn_sched_pkg::slot_t                           route_next_i,
    input logic                                           route_has_prev_i,
    input logic                                           route_has_next_i,
    input logic                                           flip_done_i
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  // The scheduler's issue context, field for field
  typedef struct packed {
    logic                 valid;
    slot_t                slot;
    slot_t                prev_slot;
    slot_t                next_slot;
    logic                 has_prev;
    logic                 has_next;
    tag_t                 tag;
    logic [GROUP_W-1:0]   group;
    logic                 col_ok;
    logic                 row_ok;
    logic                 veto_prev;
    logic                 veto_next;
    logic [DEC_TAG_W-1:0] dec_tag;
  } issue_ctx_t;

  issue_ctx_t issue;
  logic       capture;
  logic       overrun;
  logic       newest_live;
  logic       active;
  logic       idle;

  dsn_sched_issue #(
      .CFG        (CFG),
      .OUTSTANDING(outstanding(CFG)),
      .ctx_t      (issue_ctx_t)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cycle_i             (cycle_i),
      .period_start_i      (period_start_i),
      .period_cycle_i      (period_cycle_i),
      .newest_tag_i        (newest_tag_i),
      .flush_i             (flush_i),
      .passes_i            (passes_i),
      .veto_passes_i       (veto_passes_i),
      .rec_valid_i         (rec_valid_i),
      .rec_block_i         (rec_block_i),
      .rec_protected_i     (rec_protected_i),
      .rec_sound_i         (rec_sound_i),
      .rec_chain_i         (rec_chain_i),
      .rec_frozen_i        (rec_frozen_i),
      .rec_complete_i      (rec_complete_i),
      .rec_complete_cycle_i(rec_complete_cycle_i),
      .rec_loaded_i        (rec_loaded_i),
      .tag_slot_i          (tag_slot_i),
      .tag_mapped_i        (tag_mapped_i),
      .group_nonzero_i     (group_nonzero_i),
      .group_active_i      (group_active_i),
      .slot_busy_i         (slot_busy_i),
      .own_done_i          (own_done_i),
      .own_slot_i          (own_slot_i),
      .route_done_i        (route_done_i),
      .route_prev_i        (route_prev_i),
      .route_next_i        (route_next_i),
      .route_has_prev_i    (route_has_prev_i),
      .route_has_next_i    (route_has_next_i),
      .flip_done_i         (flip_done_i),
      .issue_o             (issue),
      .capture_o           (capture),
      .overrun_o           (overrun),
      .newest_live_o       (newest_live),
      .newest_live_tag_o   (),
      .active_o            (active),
      .idle_o              (idle)
  );

  // A frozen or unprotected block is never issued, so its row side is never closed
  logic row_open;
  assign row_open = !issue.valid || issue.row_ok;

  // The column side may be closed, which keeps the veto on that side in use
  logic column_closed;
  assign column_closed = issue.valid && !issue.col_ok;

`ifdef FORMAL
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Every run starts in reset, and the inputs are free from then on
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      row_open_p : assert (row_open);
    end
  end

  // The two descriptor bits are taken together from the same record for every age that can
  // be issued, and a set is waited on or issued only while it is live. The sequencer states
  // are given as numbers because the front end does not take enumeration constants through
  // a hierarchical name (3 is SEQ_WAIT and 4 is SEQ_ISSUE).
  if (INVARIANTS) begin : g_invariants
    always_comb begin
      if (rst_n) begin
        row_live_p : assert (u_issue.row_ok_q[4:1] == u_issue.live_static_q[4:1]);
        newest_static_p : assert (!u_issue.live_static_q[0]);
        set_live_p :
        assert (!((u_issue.state_q == 3'd4 && u_issue.mask_q != '0) || u_issue.state_q == 3'd3)
            || u_issue.set_live);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      issue_c : cover (issue.valid);
      column_closed_c : cover (column_closed);
      newest_live_c : cover (newest_live);
    end
  end
`else
  row_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) row_open);

  issue_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue.valid);

  newest_live_c :
  cover property (@(posedge clk) disable iff (!rst_n) newest_live);
`endif

endmodule
