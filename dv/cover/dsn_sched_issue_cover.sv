// Cover points of the decode sequencer: skips, early stop, the group budget and overruns
module dsn_sched_issue_cover (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                             2:0] state_q,
    input logic [                             2:0] order_q,
    input logic [                             3:0] pass_q,
    input logic [       dsn_sched_pkg::GROUPS-1:0] mask_q,
    input logic [       dsn_sched_pkg::GROUPS-1:0] load_nonzero,
    input logic                                    counted_q,
    input logic [$clog2(dsn_fec_pkg::G_MAX+1)-1:0] budget_q,
    input logic                                    past_issue,
    input logic                                    abort,
    input logic                                    flush_i,
    input logic                                    period_start_i,
    input logic                                    newest_slow_q,
    input logic                                    newest_live_q,
    input logic                                    newest_decided_q
);

  // Values of seq_state_e in the sequencer
  localparam logic [2:0] SEQ_IDLE = 3'd0;
  localparam logic [2:0] SEQ_DRAIN = 3'd1;
  localparam logic [2:0] SEQ_ISSUE = 3'd4;
  localparam logic [2:0] SEQ_END = 3'd5;

  // Values of the cycle before
  logic [                      2:0] state_past;
  logic [                      2:0] order_past;
  logic [                      3:0] pass_past;
  logic [dsn_sched_pkg::GROUPS-1:0] nonzero_past;

  always_ff @(posedge clk) begin
    state_past   <= state_q;
    order_past   <= order_q;
    pass_past    <= pass_q;
    nonzero_past <= load_nonzero;
  end

  // First cycle of a set's issue, where the mask holds what was loaded
  logic set_loaded;

  assign set_loaded = state_q == SEQ_ISSUE && (state_past != SEQ_ISSUE || order_past != order_q
      || pass_past != pass_q);

  c_group_skip_zero :
  cover property (@(posedge clk) disable iff (!rst_n) set_loaded && mask_q != '0 && ~nonzero_past != '0);

  // Nonzero groups whose components all failed on their present state
  c_group_skip_failed :
  cover property (@(posedge clk) disable iff (!rst_n) set_loaded && counted_q && mask_q != nonzero_past);

  c_early_stop :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_END && $past(
      state_q == SEQ_DRAIN && !abort && pass_q != '0
  ));

  c_quiet_period :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_END && $past(
      state_q == SEQ_DRAIN && !abort && pass_q == '0
  ));

  c_group_budget_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == SEQ_ISSUE && !abort && mask_q != '0 && !counted_q && 32'(budget_q) == dsn_fec_pkg::G_MAX);

  c_overrun_issue_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == SEQ_ISSUE && !abort && mask_q != '0 && (counted_q || 32'(budget_q) != dsn_fec_pkg::G_MAX)
    && past_issue);

  // one pass fewer in a period whose set k turned out not live
  c_short_not_live :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      newest_decided_q
  ) && !newest_live_q && newest_slow_q);

  c_overrun_period_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    period_start_i && !flush_i && state_q != SEQ_IDLE && state_q != SEQ_END);

endmodule

bind dsn_sched_issue dsn_sched_issue_cover u_cover (.*);
