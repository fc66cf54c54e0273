// Arrival unit to syndrome store: the row states and column loads that the store relies on
module dsn_border_arrival_store
  import dsn_fec_pkg::*;
  import dsn_link_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type row_syn_t = dsn_fec_pkg::row_syn_t,
    parameter type col_load_t = dsn_fec_pkg::col_load_t,
    parameter type blk_event_t = dsn_fec_pkg::blk_event_t,
    parameter int unsigned ROLE = LINK_SIM,
    // Row inputs in use, one for each parity lane of a word
    parameter int unsigned ROW_INPUTS = dsn_sc_seg_pkg::sc_lanes(CFG),
    // Cycles from the completion to its column load
    parameter int unsigned LOAD_LAG = 0
) (
    input logic                          clk,
    // The concurrent forms sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input row_syn_t   [ARRIVAL_ROWS-1:0] row_syn,
    // Only the valids of the load and the event are compared here
    // verilator lint_off UNUSEDSIGNAL
    input col_load_t                     col_load,
    input blk_event_t                    complete
    // verilator lint_on UNUSEDSIGNAL
);

  `include "dsn_link_defs.svh"

  localparam bit FORWARD = forward_checked(ROLE);
  localparam int unsigned LANE_W = $clog2(CFG.lanes);

  // Row inputs in use
  logic rows_used;

  always_comb begin
    rows_used = 1'b1;
    for (int unsigned index = ROW_INPUTS; index < ARRIVAL_ROWS; index++) begin
      if (row_syn[index].valid) rows_used = 1'b0;
    end
  end

  // A store lane takes at most one row of each block parity a cycle
  logic rows_fit;

  always_comb begin
    rows_fit = 1'b1;
    for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
      for (int unsigned other = index + 1; other < ARRIVAL_ROWS; other++) begin
        if (row_syn[index].valid && row_syn[other].valid
            && row_syn[index].row[LANE_W-1:0] == row_syn[other].row[LANE_W-1:0]
            && row_syn[index].block[0] == row_syn[other].block[0]) begin
          rows_fit = 1'b0;
        end
      end
    end
  end

  `DSN_BORDER_PROP(rows_used, FORWARD, rows_used)
  `DSN_BORDER_PROP(rows_fit, FORWARD, rows_fit)
  // Completions of the last LOAD_LAG cycles
  logic [LOAD_LAG:0] completed;

  assign completed[0] = complete.valid;

  for (genvar age = 1; age <= LOAD_LAG; age++) begin : g_lag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        completed[age] <= 1'b0;
      end else begin
        completed[age] <= completed[age-1];
      end
    end
  end

  `DSN_BORDER_PROP(load_with_complete, FORWARD, col_load.valid == completed[LOAD_LAG])

endmodule
