// One lane of the syndrome store: 32 entries of 32 bits for each of the five sets.
// Every source XORs into its entry, so updates that meet in a cycle add in any order.
// A slot clear takes the arrivals of the same cycle as its new contents.
module dsn_store_lane #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG)
) (
    input logic clk,
    input logic rst_n,
    input upd_t own_i,
    input logic fail_i,
    input upd_t near_i,
    input upd_t arriving_i,
    input upd_t [1:0] row_i,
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

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  // Entries carry no reset: a slot is cleared when it is given to a block
  logic [SLOTS-1:0][GROUPS-1:0][STATE_W-1:0] state_q  /*verilator public_flat_rd*/;

  // verilator lint_off UNUSEDSIGNAL
  // The value of the update is not needed to decode its target.
  function automatic logic hits(upd_t upd, slot_t slot, logic [GROUP_W-1:0] entry);
    return upd.valid && upd.slot == slot && upd.entry == entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        logic [STATE_W-1:0] next;
        next = (clear_valid_i && clear_slot_i == SLOT_W'(slot)) ? '0 : state_q[slot][entry];
        if (hits(own_i, SLOT_W'(slot), GROUP_W'(entry))) next ^= own_i.value;
        if (hits(near_i, SLOT_W'(slot), GROUP_W'(entry))) next ^= near_i.value;
        if (hits(arriving_i, SLOT_W'(slot), GROUP_W'(entry))) next ^= arriving_i.value;
        if (hits(row_i[0], SLOT_W'(slot), GROUP_W'(entry))) next ^= row_i[0].value;
        if (hits(row_i[1], SLOT_W'(slot), GROUP_W'(entry))) next ^= row_i[1].value;
        if (col_valid_i && col_slot_i == SLOT_W'(slot)) next ^= col_state_i[entry];
        state_q[slot][entry] <= next;
      end
    end
  end

  // Failed and unchanged since. Any write makes the entry worth decoding again, and a write
  // wins over a failure mark in the same cycle, which only costs a decode.
  logic [SLOTS-1:0][GROUPS-1:0] stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned entry = 0; entry < GROUPS; entry++) begin
          logic written;
          written = (clear_valid_i && clear_slot_i == SLOT_W'(slot))
              || (col_valid_i && col_slot_i == SLOT_W'(slot))
              || hits(own_i, SLOT_W'(slot), GROUP_W'(entry)) ||
              hits(near_i, SLOT_W'(slot), GROUP_W'(entry)) ||
              hits(arriving_i, SLOT_W'(slot), GROUP_W'(entry)) ||
              hits(row_i[0], SLOT_W'(slot), GROUP_W'(entry)) ||
              hits(row_i[1], SLOT_W'(slot), GROUP_W'(entry));
          if (written) begin
            stale_q[slot][entry] <= 1'b0;
          end else if (fail_i && own_i.slot == SLOT_W'(slot) && own_i.entry == GROUP_W'(entry)) begin
            stale_q[slot][entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Read port and nonzero flags. The read goes straight into the decoder input registers.
  assign read_state_o = state_q[read_slot_i][read_entry_i];

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        nonzero_o[slot][entry] = state_q[slot][entry] != '0;
        active_o[slot][entry]  = nonzero_o[slot][entry] && !stale_q[slot][entry];
      end
    end
  end

`ifndef SYNTHESIS
  // A failure mark and an own clear never meet
  fail_or_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(fail_i && own_i.valid));

  // An accepted decode leaves its component at zero
  own_clears_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_i.valid |-> state_q[own_i.slot][own_i.entry] == own_i.value);

  // Nothing else writes a component while its own clear lands
  own_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_i.valid |-> !((near_i.valid && near_i.slot == own_i.slot && near_i.entry == own_i.entry)
          || (arriving_i.valid && arriving_i.slot == own_i.slot
              && arriving_i.entry == own_i.entry)
          || (col_valid_i && col_slot_i == own_i.slot)
          || (clear_valid_i && clear_slot_i == own_i.slot)));

  slots_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!own_i.valid || own_i.slot < SLOT_W'(SLOTS)) && (!near_i.valid || near_i.slot < SLOT_W'(SLOTS))
          && (!arriving_i.valid || arriving_i.slot < SLOT_W'(SLOTS)));
`endif

endmodule
