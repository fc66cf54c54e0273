// One lane of the syndrome store: 32 entries of 32 bits for each of the five sets.
// The sparse updates of a cycle (own clear, the two queue outputs and the arrival rows) are
// XOR-merged first, so no two of them hit one entry and each entry ORs them together. A column
// load XORs into a whole set beside them, and a slot clear takes the arrivals of the same cycle
// as its new contents. Every set runs on its own gated clock, which is open only when written.
module dsn_store_lane #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned ROW_PORTS = 2,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG)
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode_i,
    input upd_t own_i,
    input logic fail_i,
    input upd_t near_i,
    input upd_t arriving_i,
    input upd_t [ROW_PORTS-1:0] row_i,
    input logic col_valid_i,
    input dsn_sched_pkg::slot_t col_slot_i,
    input logic [GROUPS-1:0][STATE_W-1:0] col_state_i,
    input logic clear_valid_i,
    input dsn_sched_pkg::slot_t clear_slot_i,
    input dsn_sched_pkg::slot_t read_slot_i,
    input logic [GROUP_W-1:0] read_entry_i,
    output logic [STATE_W-1:0] read_state_o,
    output logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] nonzero_o,
    output logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] active_o
);

  // The testbench reads state_q by its flat name, which needs the lane inlined
  /* verilator inline_module */

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned SPARSE = 3 + ROW_PORTS;

  // Sparse updates
  upd_t [SPARSE-1:0] sparse;
  upd_t [SPARSE-1:0] merged;

  always_comb begin
    sparse[0] = own_i;
    sparse[1] = near_i;
    sparse[2] = arriving_i;
    for (int unsigned port = 0; port < ROW_PORTS; port++) begin
      sparse[3+port] = row_i[port];
    end
  end

  dsn_store_merge #(
      .PORTS(SPARSE),
      .upd_t(upd_t)
  ) u_merge (
      .upd_i(sparse),
      .upd_o(merged)
  );

  // Targets
  logic [SPARSE-1:0][ SLOTS-1:0] slot_hit;
  logic [SPARSE-1:0][GROUPS-1:0] entry_hit;
  logic [ SLOTS-1:0]             cleared;
  logic [ SLOTS-1:0]             loaded;
  logic [ SLOTS-1:0]             slot_written;

  always_comb begin
    slot_written = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      cleared[slot] = clear_valid_i && clear_slot_i == SLOT_W'(slot);
      loaded[slot] = col_valid_i && col_slot_i == SLOT_W'(slot);
      slot_written[slot] = cleared[slot] || loaded[slot];
      for (int unsigned port = 0; port < SPARSE; port++) begin
        slot_hit[port][slot] = merged[port].valid && merged[port].slot == SLOT_W'(slot);
        slot_written[slot] |= sparse[port].valid && sparse[port].slot == SLOT_W'(slot);
      end
    end
    for (int unsigned port = 0; port < SPARSE; port++) begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        entry_hit[port][entry] = merged[port].entry == GROUP_W'(entry);
      end
    end
  end

  // Next states
  logic [SLOTS-1:0][GROUPS-1:0][STATE_W-1:0] state_next;
  logic [SLOTS-1:0][GROUPS-1:0]              written;
  // verilator lint_off MULTIDRIVEN
  // Every set is written from its own block on its own gated clock
  logic [SLOTS-1:0][GROUPS-1:0][STATE_W-1:0] state_q  /*verilator public_flat_rd*/;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        logic [STATE_W-1:0] delta;
        delta = '0;
        written[slot][entry] = cleared[slot] || loaded[slot];
        for (int unsigned port = 0; port < SPARSE; port++) begin
          if (slot_hit[port][slot] && entry_hit[port][entry]) begin
            delta |= merged[port].value;
            written[slot][entry] = 1'b1;
          end
        end
        state_next[slot][entry] = (cleared[slot] ? '0 : state_q[slot][entry])
            ^ (loaded[slot] ? col_state_i[entry] : '0) ^ delta;
      end
    end
  end

  // Entries carry no reset: a slot is cleared when it is given to a block. Every set has its
  // own clock gate, and the next state equals the held one wherever nothing hits.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_set
    logic set_clk;

    dsn_clock_gate u_clock_gate (
        .clk(clk),
        .enable_i(slot_written[slot]),
        .test_en_i(test_mode_i),
        .gclk(set_clk)
    );

    always_ff @(posedge set_clk) begin
      state_q[slot] <= state_next[slot];
    end
  end
  // verilator lint_on MULTIDRIVEN

  // Failed and unchanged since. Any write makes the entry worth decoding again, and a write
  // wins over a failure mark in the same cycle, which only costs a decode.
  logic [SLOTS-1:0][GROUPS-1:0] stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned entry = 0; entry < GROUPS; entry++) begin
          if (written[slot][entry]) begin
            stale_q[slot][entry] <= 1'b0;
          end else if (fail_i && own_i.slot == SLOT_W'(slot) && own_i.entry == GROUP_W'(entry)) begin
            stale_q[slot][entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Read port and nonzero flags. The read goes straight into the decoder input registers, and
  // a slot number past the last set reads as zero.
  always_comb begin
    read_state_o = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (read_slot_i == SLOT_W'(slot)) read_state_o |= state_q[slot][read_entry_i];
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        nonzero_o[slot][entry] = state_q[slot][entry] != '0;
        active_o[slot][entry]  = nonzero_o[slot][entry] && !stale_q[slot][entry];
      end
    end
  end

`ifndef SYNTHESIS
  logic own_alone;
  always_comb begin
    own_alone = !((near_i.valid && near_i.slot == own_i.slot && near_i.entry == own_i.entry)
        || (arriving_i.valid && arriving_i.slot == own_i.slot && arriving_i.entry == own_i.entry)
        || (col_valid_i && col_slot_i == own_i.slot)
        || (clear_valid_i && clear_slot_i == own_i.slot));
    for (int unsigned port = 0; port < ROW_PORTS; port++) begin
      if (row_i[port].valid && row_i[port].slot == own_i.slot) own_alone = 1'b0;
    end
  end

  // A failure mark and an own clear never meet
  fail_or_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(fail_i && own_i.valid));

  // An accepted decode leaves its component at zero
  own_clears_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_i.valid |-> own_i.slot < SLOT_W'(SLOTS)
          && state_q[own_i.slot] [own_i.entry] == own_i.value);

  // Nothing else writes a component while its own clear lands, and no row lands in a set
  // that is being decoded
  own_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_i.valid |-> own_alone);

  // Sets cleared since reset. A set holds power-up contents until the scheduler first gives
  // it to a block, which always clears it, so the gate check starts there.
  logic [SLOTS-1:0] set_cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_cleared_q <= '0;
    end else begin
      set_cleared_q <= set_cleared_q | cleared;
    end
  end

  // A set whose clock is stopped would have kept its state anyway
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_gate_checks
    gate_holds_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        set_cleared_q[slot] && !slot_written[slot] |-> state_next[slot] == state_q[slot]);
  end

  slots_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!own_i.valid || own_i.slot < SLOT_W'(SLOTS)) && (!near_i.valid || near_i.slot < SLOT_W'(SLOTS))
          && (!arriving_i.valid || arriving_i.slot < SLOT_W'(SLOTS)));
`endif

endmodule
