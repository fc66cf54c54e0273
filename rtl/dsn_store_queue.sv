// Lane update queue of the syndrome store, four in and one out a cycle.
// An update that hits the entry at the tail is XOR-merged into it instead of taking a place.
// Per-slot counts tell the scheduler which sets still have updates on their way.
module dsn_store_queue #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned DEPTH = 16,
    parameter type upd_t = dsn_sched_pkg::store_upd_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  upd_t [dsn_sched_pkg::UPD_PORTS-1:0] push_i,
    output logic                                ready_o,
    output upd_t                                pop_o,
    output logic [    dsn_sched_pkg::SLOTS-1:0] slot_busy_o,
    output logic [         $clog2(DEPTH+1)-1:0] level_o
);

  import dsn_sched_pkg::*;

  localparam int unsigned PORTS = UPD_PORTS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  if (DEPTH < 3 * PORTS || (DEPTH & (DEPTH - 1)) != 0 || CFG.lanes == 0) begin : g_depth_check
    $error("dsn_store_queue depth must be a power of two of at least sixteen");
  end

  upd_t [  DEPTH-1:0]              entry_q;
  logic [  PTR_W-1:0]              head_q;
  logic [  PTR_W-1:0]              tail_q;
  logic [LEVEL_W-1:0]              level_q;
  logic [  SLOTS-1:0][LEVEL_W-1:0] slot_count_q;

  // Tail merge
  logic [  PTR_W-1:0]              last;
  logic                            tail_open;
  logic [  PORTS-1:0]              merge_hit;
  logic [  PORTS-1:0]              append;

  assign last      = tail_q - PTR_W'(32'd1);
  assign tail_open = level_q >= LEVEL_W'(32'd2);

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      merge_hit[port] = push_i[port].valid && tail_open && entry_q[last].slot == push_i[port].slot
          && entry_q[last].entry == push_i[port].entry;
      append[port] = push_i[port].valid && !merge_hit[port];
    end
  end

  // An empty queue passes its first update straight to the store
  logic [PORTS-1:0] bypass;
  logic [PORTS-1:0] store;

  always_comb begin
    bypass = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (level_q == '0 && append[port] && bypass == '0) bypass = PORTS'(32'd1) << port;
    end
    store = append & ~bypass;
  end

  // Places of the stored updates
  logic [PORTS-1:0][PTR_W-1:0] place;
  logic [$clog2(PORTS+1)-1:0] append_count;

  always_comb begin
    append_count = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      place[port] = tail_q + PTR_W'(append_count);
      append_count += $bits(append_count)'(store[port]);
    end
  end

  logic pop;
  assign pop = level_q != '0;

  always_comb begin
    pop_o = pop ? entry_q[head_q] : '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (bypass[port]) pop_o = push_i[port];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (merge_hit[port]) begin
        entry_q[last].value <= entry_q[last].value ^ push_i[port].value;
      end
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (store[port]) begin
        entry_q[place[port]] <= push_i[port];
      end
    end
  end

  // Pointers and counts
  logic [LEVEL_W-1:0] level_next;

  assign level_next = level_q + LEVEL_W'(append_count) - LEVEL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(append_count);
      level_q <= level_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        logic [LEVEL_W-1:0] count;
        count = slot_count_q[slot];
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (store[port] && push_i[port].slot == SLOT_W'(slot)) begin
            count += LEVEL_W'(32'd1);
          end
        end
        if (pop && entry_q[head_q].slot == SLOT_W'(slot)) begin
          count -= LEVEL_W'(32'd1);
        end
        slot_count_q[slot] <= count;
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_busy_o[slot] = slot_count_q[slot] != '0;
    end
  end

  // Ready comes from a register and leaves room for three cycles of pushes, because the
  // router acts on a ready that is up to two cycles old.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= level_next <= LEVEL_W'(DEPTH - 3 * PORTS);
    end
  end

  assign ready_o = ready_q;
  assign level_o = level_q;

`ifndef SYNTHESIS
  logic [LEVEL_W-1:0] assert_slot_sum;
  always_comb begin
    assert_slot_sum = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      assert_slot_sum += slot_count_q[slot];
    end
  end

  one_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      bypass
  ) <= 1 && !(pop && |bypass));

  // Pushes come at most two cycles after the last ready
  logic [1:0] assert_ready_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_ready_q <= '0;
    end else begin
      assert_ready_q <= {assert_ready_q[0], ready_o};
    end
  end

  push_when_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|append) |-> ready_o || assert_ready_q != '0);

  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= LEVEL_W'(DEPTH));

  slot_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_slot_sum == level_q);

  slots_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> entry_q[head_q].slot < SLOT_W'(SLOTS));

  single_tail_merge_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(merge_hit) <= 1);
`endif

endmodule
