// APB4 register file with no wait states. Read data and the error flag are looked up in
// the setup phase and held in flops for the access phase, and writes take effect at the
// end of the access phase. The datapath units get the raw register values and shadow
// their own fields. Interrupt status bits are set by causes and cleared by writing one,
// and a cause wins over a clear in the same cycle.
module dsn_regs #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type apb_req_t = dsn_fec_pkg::apb_req_t,
    parameter type apb_resp_t = dsn_fec_pkg::apb_resp_t
) (
    input  logic                                                 clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    // pprot is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  apb_req_t                                             apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_resp_t                                            apb_resp_o,
    output dsn_fec_pkg::dsn_ctrl_t                               ctrl_o,
    input  dsn_fec_pkg::dsn_event_t                              events_i,
    input  logic                    [dsn_fec_pkg::LATENCY_W-1:0] latency_active_i,
    output logic                                                 irq_o
);

  import dsn_fec_pkg::*;
  import dsn_regs_pkg::*;

  localparam int unsigned BYTES = REG_W / 8;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTER_SLOTS);
  localparam logic [COUNTER_SLOTS-1:0] ONE_HOT = COUNTER_SLOTS'(1'b1);

  typedef logic [REG_W-1:0] reg_t;

  // Registers
  reg_t                                     ctrl;
  reg_t                                     tx_mode;
  reg_t                                     rx_mode;
  reg_t                                     dec_cfg;
  reg_t                                     latency;
  reg_t                                     sd_threshold;
  reg_t                                     sd_frames;
  reg_t                                     errins;
  reg_t                                     lane_mode;
  logic [        IRQ_CAUSES-1:0]            irq_status;
  logic [        IRQ_CAUSES-1:0]            irq_enable;

  logic                                     ready;
  logic                                     setup;
  logic                                     access;
  logic                                     write;
  logic [       REG_INDEX_W-1:0]            index;
  logic [   COUNTER_INDEX_W-1:0]            counter_offset;
  logic                                     counter_hit;
  reg_t                                     byte_mask;
  reg_t                                     read_value;
  logic                                     mapped;
  reg_t                                     read_data;
  logic                                     read_error;

  logic [     COUNTER_SLOTS-1:0]            clear;
  logic [     COUNTER_SLOTS-1:0][REG_W-1:0] counters;
  logic [2**COUNTER_INDEX_W-1:0][REG_W-1:0] counter_view;
  logic                                     sd;
  logic [        IRQ_CAUSES-1:0]            cause;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable && ready;
  assign index = apb_req_i.paddr[2+:REG_INDEX_W];
  assign write = access && apb_req_i.pwrite && !read_error;

  assign counter_offset = COUNTER_INDEX_W'(index - ADDR_COUNTER_BASE);
  assign counter_hit = index >= ADDR_COUNTER_BASE
      && index < ADDR_COUNTER_BASE + REG_INDEX_W'(COUNTER_SLOTS);

  always_comb begin
    for (int b = 0; b < int'(BYTES); b++) begin
      byte_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
    end
  end

  function automatic reg_t merge(reg_t value, reg_t data, reg_t strobe_mask, reg_t field_mask);
    reg_t write_mask;
    write_mask = strobe_mask & field_mask;
    return (value & ~write_mask) | (data & write_mask);
  endfunction

  // Counter block padded to a power of two for the read mux
  always_comb begin
    counter_view = '0;
    counter_view[COUNTER_SLOTS-1:0] = counters;
  end

  // The lock-lost pulse reaches the interrupt through the monitor
  // verilator lint_off UNUSEDSIGNAL
  deskew_t deskew;
  // verilator lint_on UNUSEDSIGNAL
  logic    deskew_clear;
  logic    locked_before;
  logic    lane_oof_seen;
  logic    slip_seen;
  logic    lane_missing_seen;
  logic    mfas_seen;
  logic    skew_seen;

  // Deskew state reads 0 in one-lane mode. Its causes are kept until the next lock, and a
  // cause in the cycle the lock is taken wins.
  always_comb begin
    deskew = '0;
    if (events_i.four_lane) begin
      deskew = events_i.deskew;
    end
  end

  assign deskew_clear = (deskew.locked && !locked_before) || ctrl[CTRL_RX_RESET]
      || !events_i.four_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_before     <= 1'b0;
      lane_oof_seen     <= 1'b0;
      slip_seen         <= 1'b0;
      lane_missing_seen <= 1'b0;
      mfas_seen         <= 1'b0;
      skew_seen         <= 1'b0;
    end else begin
      locked_before     <= deskew.locked;
      lane_oof_seen     <= (lane_oof_seen && !deskew_clear) || deskew.lane_oof;
      slip_seen         <= (slip_seen && !deskew_clear) || deskew.slip;
      lane_missing_seen <= (lane_missing_seen && !deskew_clear) || deskew.lane_missing;
      mfas_seen         <= (mfas_seen && !deskew_clear) || deskew.mfas_mismatch;
      skew_seen         <= (skew_seen && !deskew_clear) || deskew.skew_over;
    end
  end

  // Read mux and address map
  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    case (index)
      ADDR_ID:           read_value = ID_VALUE;
      ADDR_BUILD: begin
        read_value[BUILD_RS]              = CFG.rs_enable;
        read_value[BUILD_ERR_INS]         = CFG.err_ins_enable;
        read_value[BUILD_DECODERS_LSB+:8] = 8'(CFG.lanes);
        read_value[BUILD_D_RX_LSB+:16]    = 16'(D_RX);
      end
      ADDR_CTRL:         read_value = ctrl;
      ADDR_TX_MODE: begin
        read_value                    = tx_mode;
        read_value[TX_MODE_ANNOUNCED] = events_i.tx_announced;
        read_value[TX_MODE_APPLIED]   = events_i.tx_applied;
      end
      ADDR_RX_MODE: begin
        read_value                  = rx_mode;
        read_value[RX_MODE_CURRENT] = events_i.rx_mode;
      end
      ADDR_DEC_CFG:      read_value = dec_cfg;
      ADDR_LATENCY: begin
        read_value = latency;
        read_value[LATENCY_ACTIVE_LSB+:LATENCY_W] = latency_active_i;
      end
      ADDR_SD_THRESHOLD: read_value = sd_threshold;
      ADDR_SD_FRAMES:    read_value = sd_frames;
      ADDR_ERRINS:       read_value = errins;
      ADDR_IRQ_STATUS:   read_value = REG_W'(irq_status);
      ADDR_IRQ_ENABLE:   read_value = REG_W'(irq_enable);
      ADDR_STATUS: begin
        read_value[STATUS_IN_FRAME]  = events_i.in_frame;
        read_value[STATUS_LOF]       = events_i.lof;
        read_value[STATUS_MF_LOCKED] = events_i.mf_locked;
        read_value[STATUS_SD]        = sd;
        read_value[STATUS_RX_RS]     = events_i.rx_mode == MODE_RS;
        read_value[STATUS_TX_RS]     = events_i.tx_applied == MODE_RS;
      end
      ADDR_LANE_MODE: begin
        read_value                              = lane_mode;
        read_value[LANE_MODE_ACTIVE]            = events_i.four_lane;
        read_value[LANE_MODE_DELAY_LSB+:SKEW_W] = SKEW_W'(D_DESKEW);
      end
      ADDR_DESKEW_STATUS: begin
        read_value[DESKEW_LOCKED]                   = deskew.locked;
        read_value[DESKEW_IN_FRAME_LSB+:LINE_LANES] = deskew.lane_in_frame;
        read_value[DESKEW_LOF_LSB+:LINE_LANES]      = deskew.lane_lof;
        read_value[DESKEW_LANE_OOF]                 = lane_oof_seen;
        read_value[DESKEW_SLIP]                     = slip_seen;
        read_value[DESKEW_LANE_MISSING]             = lane_missing_seen;
        read_value[DESKEW_MFAS]                     = mfas_seen;
        read_value[DESKEW_SKEW_OVER]                = skew_seen;
      end
      ADDR_LANE_MAP: begin
        read_value[LINE_LANES*LANE_ID_W-1:0]       = deskew.lane_logical;
        read_value[LANE_MAP_VALID_LSB+:LINE_LANES] = deskew.lane_map_valid;
      end
      ADDR_DESKEW_SKEW:  read_value = REG_W'(deskew.skew);
      default: begin
        if (counter_hit) begin
          read_value = counter_view[counter_offset];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Response held from the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready      <= 1'b0;
      read_data  <= '0;
      read_error <= 1'b0;
    end else begin
      ready <= 1'b1;
      if (setup) begin
        read_data  <= read_value;
        read_error <= !mapped;
      end
    end
  end

  always_comb begin
    apb_resp_o         = '0;
    apb_resp_o.pready  = ready;
    apb_resp_o.prdata  = access && !apb_req_i.pwrite ? read_data : '0;
    apb_resp_o.pslverr = access && read_error;
  end

  // Writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl         <= '0;
      tx_mode      <= '0;
      rx_mode      <= '0;
      dec_cfg      <= DEC_CFG_RESET;
      latency      <= LATENCY_RESET;
      sd_threshold <= SD_THRESHOLD_RESET;
      sd_frames    <= SD_FRAMES_RESET;
      errins       <= '0;
      irq_enable   <= '0;
      lane_mode    <= '0;
    end else if (write) begin
      case (index)
        ADDR_CTRL: ctrl <= merge(ctrl, apb_req_i.pwdata, byte_mask, CTRL_MASK);
        ADDR_TX_MODE: begin
          if (CFG.rs_enable) begin
            tx_mode <= merge(tx_mode, apb_req_i.pwdata, byte_mask, TX_MODE_MASK);
          end
        end
        ADDR_RX_MODE: rx_mode <= merge(rx_mode, apb_req_i.pwdata, byte_mask, RX_MODE_MASK);
        ADDR_DEC_CFG: dec_cfg <= merge(dec_cfg, apb_req_i.pwdata, byte_mask, DEC_CFG_MASK);
        ADDR_LATENCY: latency <= merge(latency, apb_req_i.pwdata, byte_mask, LATENCY_MASK);
        ADDR_SD_THRESHOLD: begin
          sd_threshold <= merge(sd_threshold, apb_req_i.pwdata, byte_mask, SD_THRESHOLD_MASK);
        end
        ADDR_SD_FRAMES: begin
          sd_frames <= merge(sd_frames, apb_req_i.pwdata, byte_mask, SD_FRAMES_MASK);
        end
        ADDR_ERRINS: begin
          if (CFG.err_ins_enable) begin
            errins <= merge(errins, apb_req_i.pwdata, byte_mask, ERRINS_MASK);
          end
        end
        ADDR_LANE_MODE: begin
          lane_mode <= merge(lane_mode, apb_req_i.pwdata, byte_mask, LANE_MODE_MASK);
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable <= IRQ_CAUSES
              '(merge(REG_W'(irq_enable), apb_req_i.pwdata, byte_mask, REG_W'({IRQ_CAUSES{1'b1}})));
        end
        default: ;
      endcase
    end
  end

  // Interrupt status, a cause wins over a clear
  logic [IRQ_CAUSES-1:0] irq_clear;

  always_comb begin
    irq_clear = '0;
    if (write && index == ADDR_IRQ_STATUS) begin
      irq_clear = IRQ_CAUSES'(apb_req_i.pwdata & byte_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_o      <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | cause;
      irq_o      <= |(irq_status & irq_enable);
    end
  end

  // Counter clears, on any write whatever the strobes
  always_comb begin
    clear = '0;
    // FRAME_CORR is read-only and ignores writes
    if (write && counter_hit && index != ADDR_FRAME_CORR) begin
      clear = ONE_HOT << counter_offset;
    end
  end

  dsn_perf_monitor u_perf_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .events_i(events_i),
      .sd_threshold_i(sd_threshold[19:0]),
      .sd_frames_i(sd_frames[7:0]),
      .rx_reset_i(ctrl[CTRL_RX_RESET]),
      .clear_i(clear),
      .counters_o(counters),
      .sd_o(sd),
      .cause_o(cause)
  );

  // Raw fields to the datapaths
  always_comb begin
    ctrl_o               = '0;
    ctrl_o.tx_reset      = ctrl[CTRL_TX_RESET];
    ctrl_o.rx_reset      = ctrl[CTRL_RX_RESET];
    ctrl_o.loopback      = ctrl[CTRL_LOOPBACK];
    ctrl_o.tx_mode       = fec_mode_e'(tx_mode[0]);
    ctrl_o.rx_force      = rx_mode[1:0];
    ctrl_o.passes        = dec_cfg[3:0];
    ctrl_o.veto_passes   = dec_cfg[DEC_CFG_VETO_LSB+:4];
    ctrl_o.latency       = latency[LATENCY_W-1:0];
    ctrl_o.sd_threshold  = sd_threshold[19:0];
    ctrl_o.sd_frames     = sd_frames[7:0];
    ctrl_o.errins_rate   = errins[15:0];
    ctrl_o.errins_enable = errins[ERRINS_ENABLE];
    ctrl_o.four_lane     = lane_mode[LANE_MODE_FOUR_LANE];
  end

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_resp_o.pready);

  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_req_i.psel && apb_req_i.penable |-> $past(
      apb_req_i.psel
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup && ready |=> apb_req_i.psel && apb_req_i.penable);

  a_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup && ready |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  a_write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup && ready && apb_req_i.pwrite |=> $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ));

  a_no_error_outside_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_resp_o.pslverr |-> apb_req_i.psel && apb_req_i.penable);

  a_deskew_idle_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    !events_i.four_lane |=> !(lane_oof_seen || slip_seen || lane_missing_seen || mfas_seen
      || skew_seen));

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq_o == $past(
      |(irq_status & irq_enable)
  ));

  // A build without the RS codec never sends RS frames
  a_tx_staircase_without_codec :
  assert property (@(posedge clk) disable iff (!rst_n)
    CFG.rs_enable || ctrl_o.tx_mode == MODE_STAIRCASE);
`endif

endmodule
