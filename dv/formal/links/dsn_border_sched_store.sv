// Window scheduler to syndrome store: slots, clears and the ready margin of the updates
module dsn_border_sched_store
  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;
  import dsn_link_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    // Cycles after a lane ready that the store still takes full input
    parameter int unsigned MARGIN = 2,
    parameter int unsigned ROLE = LINK_SIM,
    localparam int unsigned LANES = CFG.lanes
) (
    input logic                             clk,
    // The concurrent forms sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input slot_t [ TAGS-1:0]                tag_slot,
    input logic  [ TAGS-1:0]                tag_mapped,
    input logic                             col_valid,
    input slot_t                            col_slot,
    input logic                             clear_valid,
    input slot_t                            clear_slot,
    // Entries and values carry no promise here
    // verilator lint_off UNUSEDSIGNAL
    input upd_t  [LANES-1:0]                own,
    input upd_t  [LANES-1:0][UPD_PORTS-1:0] upd,
    // verilator lint_on UNUSEDSIGNAL
    input slot_t                            arriving_slot,
    input logic  [LANES-1:0]                lane_ready,
    input logic  [SLOTS-1:0]                slot_busy
);

  `include "dsn_link_defs.svh"

  localparam bit FORWARD = forward_checked(ROLE);

  // Lane readiness of the last MARGIN cycles
  logic [LANES-1:0][MARGIN-1:0] ready_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_history <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        ready_history[lane] <= MARGIN'({ready_history[lane], lane_ready[lane]});
      end
    end
  end

  logic in_margin;
  logic slots_legal;

  always_comb begin
    in_margin   = 1'b1;
    slots_legal = arriving_slot < SLOT_W'(SLOTS);
    if (col_valid && col_slot >= SLOT_W'(SLOTS)) slots_legal = 1'b0;
    if (clear_valid && clear_slot >= SLOT_W'(SLOTS)) slots_legal = 1'b0;
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      if (tag_mapped[tag] && tag_slot[tag] >= SLOT_W'(SLOTS)) slots_legal = 1'b0;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (own[lane].valid && own[lane].slot >= SLOT_W'(SLOTS)) slots_legal = 1'b0;
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if (upd[lane][port].valid) begin
          if (upd[lane][port].slot >= SLOT_W'(SLOTS)) slots_legal = 1'b0;
          if (!lane_ready[lane] && ready_history[lane] == '0) in_margin = 1'b0;
        end
      end
    end
  end

  `DSN_BORDER_PROP(upd_in_margin, FORWARD, in_margin)
  `DSN_BORDER_PROP(slots_legal, FORWARD, slots_legal)
  // A queued update of a cleared slot would land in the new block
  `DSN_BORDER_PROP(clear_idle, FORWARD, !clear_valid || !slot_busy[clear_slot])

endmodule
