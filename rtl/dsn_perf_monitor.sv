// Performance monitor: saturating event counters, corrected bits per frame time and the
// signal-degrade state. A clear in the cycle a counter counts leaves that cycle's count.
// The degrade threshold and frame count are taken at each frame start and apply to
// the frame time that starts there.
module dsn_perf_monitor (
    input logic clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input dsn_fec_pkg::dsn_event_t events_i,
    input logic [19:0] sd_threshold_i,
    input logic [7:0] sd_frames_i,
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
  localparam int unsigned FLIPS_W = 7;
  localparam int unsigned THRESHOLD_W = 20;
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
  logic       [      FLIPS_W-1:0]            flips;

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

  assign flips = FLIPS_W'(events.flips.ones) + FLIPS_W'(events.flips.zeros);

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

  // Corrected bits per frame time
  count_t                   accumulated;
  count_t                   frame_corr;
  logic                     frame_seen;
  logic                     frame_done;
  logic                     degraded;
  logic   [THRESHOLD_W-1:0] threshold;
  logic   [      RUN_W-1:0] frames_needed;
  logic   [      RUN_W-1:0] frames_used;
  logic   [      RUN_W-1:0] run;
  logic                     sd;
  logic                     sd_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulated   <= '0;
      frame_corr    <= '0;
      frame_seen    <= 1'b0;
      frame_done    <= 1'b0;
      degraded      <= 1'b0;
      threshold     <= THRESHOLD_W'(SD_THRESHOLD_RESET);
      frames_needed <= RUN_W'(SD_FRAMES_RESET);
      frames_used   <= RUN_W'(SD_FRAMES_RESET);
    end else begin
      frame_done <= 1'b0;
      if (events.frame_event) begin
        accumulated   <= REG_W'(flips);
        frame_seen    <= 1'b1;
        threshold     <= sd_threshold_i;
        frames_needed <= (sd_frames_i == '0) ? RUN_W'(1) : sd_frames_i;
        if (frame_seen) begin
          frame_corr  <= accumulated;
          frame_done  <= 1'b1;
          degraded    <= accumulated > REG_W'(threshold);
          frames_used <= frames_needed;
        end
      end else begin
        accumulated <= saturating_add(accumulated, INC_W'(flips));
      end
    end
  end

  // Signal degrade, raised and cleared by runs of frame times
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run      <= '0;
      sd       <= 1'b0;
      sd_event <= 1'b0;
    end else begin
      sd_event <= 1'b0;
      if (frame_done) begin
        if (degraded != sd) begin
          if (run + 1'b1 >= frames_used) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) sd != $past(sd) |-> $past(frame_done));

  a_frames_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) frames_needed != '0 && frames_used != '0);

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
