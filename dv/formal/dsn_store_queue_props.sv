// Lane update queue of the syndrome store, behind its same-cycle merge, with its
// nothing-lost, busy-flag and progress properties.
// Updates XOR into their targets, so we keep, for one watched target, the XOR of every value
// pushed to it and of every value popped for it: the two must agree whenever its set is idle.
// The watched target is free and fixed after reset, so the proof holds for every target.
module dsn_store_queue_props #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned ENTRY_W = 2,
    parameter int unsigned VALUE_W = 1,
    // Cycles after a ready in which the store may still push, as the store builds it
    parameter int unsigned MARGIN = 2,
    // Queue invariants for an induction, left out of a bounded run
    parameter bit INVARIANTS = 1'b1,
    // Watched target for the proof, or -1 to leave it free
    parameter int WATCH_SLOT = -1,
    parameter int WATCH_ENTRY = -1
) (
    input logic clk,
    input logic rst_n,
    input logic [dsn_sched_pkg::UPD_PORTS-1:0] push_valid_i,
    input dsn_sched_pkg::slot_t [dsn_sched_pkg::UPD_PORTS-1:0] push_slot_i,
    input logic [dsn_sched_pkg::UPD_PORTS-1:0][ENTRY_W-1:0] push_entry_i,
    input logic [dsn_sched_pkg::UPD_PORTS-1:0][VALUE_W-1:0] push_value_i,
    input dsn_sched_pkg::slot_t watch_slot_i,
    input logic [ENTRY_W-1:0] watch_entry_i,
    output logic ready_o
);

  import dsn_sched_pkg::*;

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(DEPTH + 2);
  localparam int unsigned GROWTH = UPD_PORTS - 1;

  typedef struct packed {
    logic               valid;
    slot_t              slot;
    logic [ENTRY_W-1:0] entry;
    logic [VALUE_W-1:0] value;
  } upd_t;

  logic                 room;
  upd_t [UPD_PORTS-1:0] push;
  upd_t [UPD_PORTS-1:0] merged;
  upd_t                 pop;
  logic [    SLOTS-1:0] slot_busy;
  logic [  LEVEL_W-1:0] level;

  always_comb begin
    for (int unsigned port = 0; port < UPD_PORTS; port++) begin
      push[port].valid = push_valid_i[port];
      push[port].slot  = push_slot_i[port];
      push[port].entry = push_entry_i[port];
      push[port].value = push_value_i[port];
    end
  end

  dsn_store_merge #(
      .upd_t(upd_t)
  ) u_merge (
      .upd_i(push),
      .upd_o(merged)
  );

  // The offers are the updates before the merge, as the store gives them
  dsn_store_queue #(
      .CFG   (dsn_fec_pkg::DSN_CFG_FORMAL),
      .DEPTH (DEPTH),
      .MARGIN(MARGIN),
      .upd_t (upd_t)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_mode_i(1'b0),
      .push_i     (merged),
      .offer_i    (push_valid_i),
      .room_o     (room),
      .pop_o      (pop),
      .slot_busy_o(slot_busy),
      .level_o    (level)
  );

  // The store registers the room flag as the lane ready, and its router may push up to two
  // cycles after the ready it saw
  logic              ready_q;
  logic [MARGIN-1:0] ready_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      ready_history <= '0;
    end else begin
      ready_q       <= room;
      ready_history <= (ready_history << 1) | MARGIN'(ready_q);
    end
  end

  assign ready_o = ready_q || ready_history != '0;

  function automatic logic watched(upd_t upd);
    return upd.valid && upd.slot == watch_slot_i && upd.entry == watch_entry_i;
  endfunction

  // XOR of the values pushed to and popped for the watched target
  logic [VALUE_W-1:0] pushed;
  logic [VALUE_W-1:0] popped;
  logic [VALUE_W-1:0] pushed_next;
  logic               watch_pushed;

  always_comb begin
    pushed_next  = pushed;
    watch_pushed = 1'b0;
    for (int unsigned port = 0; port < UPD_PORTS; port++) begin
      if (watched(push[port])) begin
        pushed_next ^= push[port].value;
      end
      if (push[port].valid && push[port].slot == watch_slot_i) begin
        watch_pushed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      pushed <= pushed_next;
      popped <= popped ^ (watched(pop) ? pop.value : '0);
    end
  end

  // Cycles that the watched set has stayed busy with no new update for it, saturating. An
  // update that waits behind at most DEPTH others leaves within DEPTH cycles.
  logic [WAIT_W-1:0] busy_wait;
  logic              watch_busy;

  assign watch_busy = slot_busy[watch_slot_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_wait <= '0;
    end else if (!watch_busy || watch_pushed) begin
      busy_wait <= '0;
    end else if (busy_wait <= WAIT_W'(DEPTH)) begin
      busy_wait <= busy_wait + 1'b1;
    end
  end

  // Checks
  logic idle_ok;
  logic progress_ok;
  logic pop_ok;

  assign idle_ok     = watch_busy || pushed == popped;
  assign progress_ok = busy_wait <= WAIT_W'(DEPTH);
  assign pop_ok      = !pop.valid || pop.slot < SLOT_W'(SLOTS);

`ifdef FORMAL
  logic first_cycle = 1'b1;
  slot_t first_slot;
  logic [ENTRY_W-1:0] first_entry;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    first_slot  <= watch_slot_i;
    first_entry <= watch_entry_i;
  end

  // Only one update of the watched target ever carries a nonzero value. The queue moves and
  // merges values by XOR alone and never looks at them, so by linearity this single marked
  // update stands for every value, and it keeps the solver clear of long parity chains.
  logic                 marked;
  logic [UPD_PORTS-1:0] marking;

  always_comb begin
    for (int unsigned port = 0; port < UPD_PORTS; port++) begin
      marking[port] = watched(push[port]) && push[port].value != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked <= 1'b0;
    end else if (marking != '0) begin
      marked <= 1'b1;
    end
  end

  always_comb begin
    assume ($countones(marking) <= 1);
    if (marked) begin
      assume (marking == '0);
    end
  end

  // The store offers updates to live slots only, and only within the ready margin
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (watch_slot_i == first_slot && watch_entry_i == first_entry);
    end
    assume (watch_slot_i < SLOT_W'(SLOTS));
    if (WATCH_SLOT >= 0) begin
      assume (watch_slot_i == SLOT_W'(WATCH_SLOT));
    end
    if (WATCH_ENTRY >= 0) begin
      assume (watch_entry_i == ENTRY_W'(WATCH_ENTRY));
    end
    for (int unsigned port = 0; port < UPD_PORTS; port++) begin
      if (push_valid_i[port]) begin
        assume (ready_o);
        assume (push_slot_i[port] < SLOT_W'(SLOTS));
      end
    end
  end

  // The gate model clocks the array every cycle, so the array must only change in cycles
  // that open the real gate
  always_comb begin
    if (rst_n) begin
      idle_p : assert (idle_ok);
      progress_p : assert (progress_ok);
      pop_slot_p : assert (pop_ok);
      level_p : assert (32'(level) <= DEPTH);
      gate_p : assert (u_queue.bank_write == '0 || u_queue.any_push);
    end
  end

  // Queue invariants that close the induction. Items sit in the array from the head on, and
  // the newest one waits in the tail register instead.
  if (INVARIANTS) begin : g_invariants
    localparam int unsigned PTR_W = $clog2(DEPTH);

    logic [LEVEL_W-1:0] held_ones;
    logic [LEVEL_W-1:0] held_count;
    logic [LEVEL_W-1:0] reach;
    logic               held_ok;

    // Items are read by their offset from the head, so that a pop shifts every term by one
    always_comb begin
      held_ones  = '0;
      held_count = '0;
      reach      = '0;
      held_ok    = 1'b1;
      for (int unsigned offset = 0; offset < DEPTH; offset++) begin
        slot_t               item_slot;
        logic  [ENTRY_W-1:0] item_entry;
        logic  [VALUE_W-1:0] item_value;
        if (LEVEL_W'(offset + 1) == level) begin
          item_slot  = u_queue.tail_item_q.slot;
          item_entry = ENTRY_W'(u_queue.tail_item_q.entry);
          item_value = VALUE_W'(u_queue.tail_item_q.value);
        end else begin
          item_slot  = u_queue.array_q[PTR_W'(u_queue.head_q+PTR_W'(offset))].slot;
          item_entry = ENTRY_W'(u_queue.array_q[PTR_W'(u_queue.head_q+PTR_W'(offset))].entry);
          item_value = VALUE_W'(u_queue.array_q[PTR_W'(u_queue.head_q+PTR_W'(offset))].value);
        end
        if (LEVEL_W'(offset) < level) begin
          if (item_slot >= SLOT_W'(SLOTS)) begin
            held_ok = 1'b0;
          end
          if (item_slot == watch_slot_i) begin
            held_count += 1'b1;
            reach = LEVEL_W'(offset + 1);
          end
          if (item_slot == watch_slot_i && item_entry == watch_entry_i && item_value != '0) begin
            held_ones += 1'b1;
          end
        end
      end
    end

    // A ready seen d cycles ago leaves room for MARGIN + 1 - d more cycles of full input
    logic ready_ok;

    always_comb begin
      ready_ok = !ready_q || 32'(level) <= DEPTH - (MARGIN + 1) * GROWTH;
      for (int unsigned age = 0; age < MARGIN; age++) begin
        if (ready_history[age] && 32'(level) > DEPTH - (MARGIN - age) * GROWTH) begin
          ready_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        legal_p : assert (held_ok);
        held_p :
        assert (pushed == VALUE_W'(marked) && 32'(held_ones) == 32'(marked && popped == '0)
              && (popped == '0 || marked));
        held_count_p : assert (u_queue.slot_count_q[watch_slot_i] == held_count);
        pointers_p : assert (PTR_W'(u_queue.tail_q - u_queue.head_q) == PTR_W'(level));
        reach_p : assert (32'(busy_wait) + 32'(reach) <= DEPTH);
        ready_p : assert (ready_ok);
      end
    end
  end
`else
  default clocking @(posedge clk);
  endclocking

  idle_a :
  assert property (disable iff (!rst_n) !watch_busy |-> pushed == popped);

  progress_a :
  assert property (disable iff (!rst_n)
      watch_busy && !watch_pushed |-> ##[0:DEPTH] !watch_busy || watch_pushed);

  pop_slot_a :
  assert property (disable iff (!rst_n) pop.valid |-> pop.slot < SLOT_W'(SLOTS));

  level_a :
  assert property (disable iff (!rst_n) 32'(level) <= DEPTH);
`endif

endmodule
