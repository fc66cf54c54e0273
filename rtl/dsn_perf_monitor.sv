// Performance monitor: saturating event counters, corrected bits per frame and the
// signal-degrade state. A clear in the cycle a counter counts leaves that cycle's count.
// FRAME_CORR is half the staircase flips of the last decode period plus the RS corrections
// of the last frame time. Signal degrade is judged at every frame start on that value, with
// the threshold and frame count taken at the same frame start.
module dsn_perf_monitor (
    input logic clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input dsn_fec_pkg::dsn_event_t events_i,
    input logic [19:0] sd_threshold_i,
    input logic [7:0] sd_frames_i,
    // Receive datapath held in reset by CTRL.RX_RESET
    input logic rx_reset_i,
    // The FRAME_CORR slot is read-only and never cleared
    // verilator lint_off UNUSEDSIGNAL
    input logic [dsn_regs_pkg::COUNTER_SLOTS-1:0] clear_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [dsn_regs_pkg::COUNTER_SLOTS-1:0][dsn_regs_pkg::REG_W-1:0] counters_o,
    output logic sd_o,
    output logic [dsn_regs_pkg::IRQ_CAUSES-1:0] cause_o
);

  import dsn_fec_pkg::*;
  import dsn_regs_pkg::*;

  localparam int unsigned INC_W = 10;
  localparam int unsigned RUN_W = 8;

  typedef logic [REG_W-1:0] count_t;

  function automatic count_t saturating_add(count_t value, logic [INC_W-1:0] amount);
    logic [REG_W:0] sum;
    sum = {1'b0, value} + (REG_W + 1)'(amount);
    return sum[REG_W] ? '1 : sum[REG_W-1:0];
  endfunction

  // The FRAME_CORR slot has no increment
  // verilator lint_off UNUSEDSIGNAL
  logic       [COUNTER_SLOTS-1:0][INC_W-1:0] increment;
  // verilator lint_on UNUSEDSIGNAL
  count_t     [COUNTER_SLOTS-1:0]            counter;

  // Events are taken into flops first, which keeps their sources' paths short. Every
  // count and cause is one cycle later than its event. The levels in the register are
  // read by the register file straight from the port.
  // verilator lint_off UNUSEDSIGNAL
  dsn_event_t                                events;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_i;
    end
  end

  // Increments per counter
  always_comb begin
    increment                  = '0;
    increment[CNT_CORR_ONES]   = INC_W'(events.flips.ones);
    increment[CNT_CORR_ZEROS]  = INC_W'(events.flips.zeros);
    increment[CNT_UNCORR_ROWS] = events.uncorr_rows;
    increment[CNT_UNCORR_CW]   = INC_W'(events.uncorr_cw);
    increment[CNT_OVERRUNS]    = INC_W'(events.overrun_event);
    increment[CNT_EARLY_DEP]   = INC_W'(events.early_event);
    increment[CNT_TX_FILL]     = INC_W'(events.fill_event);
    increment[CNT_OOF_EVENTS]  = INC_W'(events.oof_event);
    increment[CNT_DEC_ACTIVE]  = INC_W'(events.dec_active);
    increment[CNT_CYCLES]      = INC_W'(1);
  end

  // Event counters, the clear keeps this cycle's count
  for (genvar c = 0; c < COUNTER_SLOTS; c++) begin : g_counter
    if (c == CNT_FRAME_CORR) begin : g_frame_slot
      assign counter[c] = '0;
    end else begin : g_event
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[c] <= '0;
        end else if (clear_i[c]) begin
          counter[c] <= REG_W'(increment[c]);
        end else begin
          counter[c] <= saturating_add(counter[c], increment[c]);
        end
      end
    end
  end

  // Corrected bits per frame, a staircase part taken once a period and an RS part taken at
  // each frame start. A period start reaches us PERIOD_DELAY cycles after the arrival of its
  // start word and a frame start or flush FRAME_DELAY cycles after its word, and the
  // staircase part changes at s + T_SCHED + 16.
  localparam int unsigned PERIOD_DELAY = 11;
  localparam int unsigned FRAME_DELAY = 8;
  localparam int unsigned PERIOD_WAIT = T_SCHED + 16 - 2 - PERIOD_DELAY;
  localparam int unsigned WAIT_W = $clog2(PERIOD_WAIT + 1);
  localparam int unsigned GUARD = PERIOD_DELAY - FRAME_DELAY;
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned PART_W = 20;

  function automatic logic [PERIOD_W-1:0] add_period(logic [PERIOD_W-1:0] value,
                                                     logic [5:0] amount);
    logic [PERIOD_W:0] sum;
    sum = {1'b0, value} + (PERIOD_W + 1)'(amount);
    return sum[PERIOD_W] ? '1 : sum[PERIOD_W-1:0];
  endfunction

  function automatic logic [PART_W-1:0] add_part(logic [PART_W-1:0] value, logic [5:0] amount);
    logic [PART_W:0] sum;
    sum = {1'b0, value} + (PART_W + 1)'(amount);
    return sum[PART_W] ? '1 : sum[PART_W-1:0];
  endfunction

  logic                  period_pending;
  logic   [  WAIT_W-1:0] period_wait;
  logic   [         1:0] guard;
  logic   [PERIOD_W-1:0] period_flips;
  logic   [PERIOD_W-1:0] staircase_part;
  logic   [  PART_W-1:0] rs_flips;
  logic   [  PART_W-1:0] rs_part;
  logic   [PERIOD_W-1:0] staircase_next;
  logic   [  PART_W-1:0] rs_next;
  logic                  period_taken;
  logic                  period_update;
  count_t                frame_corr;
  count_t                frame_corr_next;

  // A period start that comes within GUARD cycles after a flush belongs to a period that
  // started before the flush, because it travels longer, so it is dropped too.
  assign period_taken  = events.period_event && guard == '0 && !events.flush_event;
  assign period_update = period_pending && period_wait == WAIT_W'(PERIOD_WAIT);

  always_comb begin
    staircase_next = staircase_part;
    rs_next        = rs_part;
    if (rx_reset_i) begin
      staircase_next = '0;
      rs_next        = '0;
    end else begin
      if (events.flush_event) begin
        staircase_next = '0;
      end else if (period_update) begin
        staircase_next = period_flips >> 1;
      end
      if (events.frame_event) begin
        rs_next = rs_flips;
      end
    end
  end

  assign frame_corr_next = REG_W'(staircase_next) + REG_W'(rs_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_pending <= 1'b0;
      period_wait    <= '0;
      guard          <= '0;
      period_flips   <= '0;
      staircase_part <= '0;
      rs_flips       <= '0;
      rs_part        <= '0;
      frame_corr     <= '0;
    end else begin
      staircase_part <= staircase_next;
      rs_part        <= rs_next;
      frame_corr     <= frame_corr_next;

      // Staircase flips of the running period
      if (period_taken) begin
        period_pending <= 1'b1;
        period_wait    <= '0;
        period_flips   <= PERIOD_W'(events.sc_flips);
      end else begin
        period_flips <= add_period(period_flips, events.sc_flips);
        if (period_update) begin
          period_pending <= 1'b0;
        end else if (period_pending) begin
          period_wait <= period_wait + 1'b1;
        end
      end

      if (events.flush_event) begin
        period_pending <= 1'b0;
        guard          <= 2'(GUARD);
      end else if (guard != '0) begin
        guard <= guard - 1'b1;
      end

      // RS corrections of the running frame time
      rs_flips <= events.frame_event ? PART_W'(events.rs_flips) : add_part(
          rs_flips, events.rs_flips
      );

      if (rx_reset_i) begin
        period_pending <= 1'b0;
        guard          <= '0;
        period_flips   <= '0;
        rs_flips       <= '0;
      end
    end
  end

  // Signal degrade, judged at each frame start on the value that FRAME_CORR takes with it, so
  // that STATUS.SD changes in the same cycle as FRAME_CORR
  logic [RUN_W-1:0] frames_needed;
  logic             degraded;
  logic [RUN_W-1:0] run;
  logic             sd;
  logic             sd_event;

  assign frames_needed = (sd_frames_i == '0) ? RUN_W'(1) : sd_frames_i;
  assign degraded = frame_corr_next > REG_W'(sd_threshold_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run      <= '0;
      sd       <= 1'b0;
      sd_event <= 1'b0;
    end else begin
      sd_event <= 1'b0;
      if (events.frame_event) begin
        if (degraded != sd) begin
          if (run + 1'b1 >= frames_needed) begin
            run      <= '0;
            sd       <= degraded;
            sd_event <= degraded;
          end else begin
            run <= run + 1'b1;
          end
        end else begin
          run <= '0;
        end
      end
    end
  end

  always_comb begin
    counters_o                 = counter;
    counters_o[CNT_FRAME_CORR] = frame_corr;
  end

  assign sd_o = sd;

  // Interrupt causes
  always_comb begin
    cause_o                  = '0;
    cause_o[IRQ_OOF]         = events.oof_event;
    cause_o[IRQ_LOF]         = events.lof_event;
    cause_o[IRQ_MF_LOST]     = events.mf_lost_event;
    cause_o[IRQ_UNCORR]      = (events.uncorr_rows != '0) || (events.uncorr_cw != '0);
    cause_o[IRQ_SD]          = sd_event;
    cause_o[IRQ_OVERRUN]     = events.overrun_event;
    cause_o[IRQ_EARLY]       = events.early_event;
    cause_o[IRQ_TX_FILL]     = events.fill_event;
    cause_o[IRQ_RX_MODE]     = events.rx_mode_event;
    cause_o[IRQ_DESKEW_LOST] = events.deskew.lost;
  end

`ifndef SYNTHESIS
  a_sd_at_frame_result :
  assert property (@(posedge clk) disable iff (!rst_n) sd != $past(
      sd
  ) |-> $past(
      events.frame_event
  ));

  // Periods are at least 504 cycles apart, so a period's update is made before the next
  // period start arrives
  a_one_period_pending :
  assert property (@(posedge clk) disable iff (!rst_n) events.period_event |-> !period_pending);

  a_frame_corr_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_corr == REG_W'(staircase_part) + REG_W'(rs_part));

  // The reset is released at a clock edge, and disable iff reads its value after that edge,
  // so the attempt started there is not disabled although the counter was still held. The
  // sampled reset leaves that one attempt out.
  a_cycles_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !clear_i[CNT_CYCLES] && counter[CNT_CYCLES] != '1
      |=> counter[CNT_CYCLES] == $past(
      counter[CNT_CYCLES]
  ) + 1'b1);
`endif

endmodule
