// Lane update queue of the syndrome store, four in and one out a cycle.
// An update that hits the entry at the tail is XOR-merged into it instead of taking a place.
// The tail entry waits in a register of its own, so merges never touch the array, and the
// array is written through one bank per input port. Per-slot counts tell the scheduler which
// sets still have updates on their way.
module dsn_store_queue #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned MARGIN = 2,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    localparam int unsigned GROUP_W = $clog2(dsn_fec_pkg::groups_per_set(CFG)),
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                test_mode_i,
    input  upd_t [dsn_sched_pkg::UPD_PORTS-1:0] push_i,
    input  logic [dsn_sched_pkg::UPD_PORTS-1:0] offer_i,
    output logic                                room_o,
    output upd_t                                pop_o,
    output logic [    dsn_sched_pkg::SLOTS-1:0] slot_busy_o,
    output logic [         $clog2(DEPTH+1)-1:0] level_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned PORTS = UPD_PORTS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned BANK_W = $clog2(PORTS);
  localparam int unsigned ROWS = DEPTH / PORTS;
  localparam int unsigned ROW_W = PTR_W - BANK_W;
  localparam int unsigned CANDIDATES = PORTS + 1;
  // A level this low takes full input for MARGIN more cycles after the one that sees room
  localparam int unsigned ROOM_LEVEL = DEPTH - (MARGIN + 1) * (PORTS - 1);

  if (DEPTH < 2 * PORTS || (DEPTH & (DEPTH - 1)) != 0 || (PORTS & (PORTS - 1)) != 0
      || ROOM_LEVEL < 1 || ROOM_LEVEL > DEPTH || CFG.lanes == 0) begin : g_depth_check
    $error("dsn_store_queue depth must be a power of two with room for the ready margin");
  end

  typedef struct packed {
    slot_t              slot;
    logic [GROUP_W-1:0] entry;
    logic [STATE_W-1:0] value;
  } item_t;

  item_t [  DEPTH-1:0]              array_q;
  item_t                            tail_item_q;
  logic  [  PTR_W-1:0]              head_q;
  logic  [  PTR_W-1:0]              tail_q;
  logic  [LEVEL_W-1:0]              level_q;
  logic  [  SLOTS-1:0][LEVEL_W-1:0] slot_count_q;

  // Tail merge. The tail item may take a merge unless it leaves as the head in this cycle.
  logic                             tail_open;
  logic  [  PORTS-1:0]              merge_hit;
  logic  [  PORTS-1:0]              append;
  logic  [STATE_W-1:0]              merge_value;

  assign tail_open = level_q >= LEVEL_W'(32'd2);

  always_comb begin
    merge_value = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      merge_hit[port] = push_i[port].valid && tail_open && tail_item_q.slot == push_i[port].slot
          && tail_item_q.entry == push_i[port].entry;
      append[port] = push_i[port].valid && !merge_hit[port];
      if (merge_hit[port]) merge_value ^= push_i[port].value;
    end
  end

  // An empty queue passes its first update straight to the store. The offers are the updates
  // before the same-cycle merge, and the first of them is never merged away, so the choice
  // needs no compare.
  logic [PORTS-1:0] bypass;
  logic [PORTS-1:0] store;

  always_comb begin
    bypass = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (level_q == '0 && offer_i[port] && bypass == '0) bypass = PORTS'(32'd1) << port;
    end
    store = append & ~bypass;
  end

  logic pop;
  logic pop_tail;
  assign pop      = level_q != '0;
  assign pop_tail = level_q == LEVEL_W'(32'd1);

  // Array writes. The candidates are the old tail item, which moves into the array when newer
  // items arrive, and the stored pushes in order. The newest one becomes the tail item, and the
  // others take consecutive places from tail - 1 on, so each bank gets at most one of them.
  logic  [     CANDIDATES-1:0]            candidate_valid;
  item_t [     CANDIDATES-1:0]            candidate;
  logic  [     CANDIDATES-1:0][PTR_W-1:0] candidate_place;
  logic  [     CANDIDATES-1:0]            candidate_write;
  logic  [$clog2(PORTS+1)-1:0]            store_count;
  logic                                   tail_moves;

  always_comb begin
    tail_moves = 1'b0;
    store_count = '0;
    candidate_valid = '0;
    candidate_write = '0;
    candidate[0] = tail_item_q;
    candidate[0].value = tail_item_q.value ^ merge_value;
    candidate_place[0] = tail_q - PTR_W'(32'd1);
    for (int unsigned port = 0; port < PORTS; port++) begin
      candidate[port+1].slot  = push_i[port].slot;
      candidate[port+1].entry = push_i[port].entry;
      candidate[port+1].value = push_i[port].value;
      candidate_place[port+1] = tail_q + PTR_W'(store_count);
      candidate_valid[port+1] = store[port];
      store_count += $bits(store_count)'(store[port]);
    end
    tail_moves = store != '0 && pop && !pop_tail;
    candidate_valid[0] = tail_moves;

    // the newest candidate stays behind as the tail item
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      logic newer;
      newer = 1'b0;
      for (int unsigned later = index + 1; later < CANDIDATES; later++) begin
        newer |= candidate_valid[later];
      end
      candidate_write[index] = candidate_valid[index] && newer;
    end
  end

  logic  [PORTS-1:0]            bank_write;
  logic  [PORTS-1:0][ROW_W-1:0] bank_row;
  item_t [PORTS-1:0]            bank_item;

  always_comb begin
    bank_write = '0;
    bank_row   = '0;
    bank_item  = '0;
    for (int unsigned bank = 0; bank < PORTS; bank++) begin
      for (int unsigned index = 0; index < CANDIDATES; index++) begin
        if (candidate_write[index] && candidate_place[index][BANK_W-1:0] == BANK_W'(bank)) begin
          bank_write[bank] = 1'b1;
          bank_row[bank] |= candidate_place[index][PTR_W-1:BANK_W];
          bank_item[bank] |= candidate[index];
        end
      end
    end
  end

  // The array runs on a clock that is open only in cycles with an update on the way in
  logic array_clk;
  logic any_push;

  always_comb begin
    any_push = 1'b0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      any_push |= push_i[port].valid;
    end
  end

  dsn_clock_gate u_clock_gate (
      .clk(clk),
      .enable_i(any_push),
      .test_en_i(test_mode_i),
      .gclk(array_clk)
  );

  always_ff @(posedge array_clk) begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned bank = 0; bank < PORTS; bank++) begin
        if (bank_write[bank] && bank_row[bank] == ROW_W'(row)) begin
          array_q[row*PORTS+bank] <= bank_item[bank];
        end
      end
    end
  end

  // Tail item
  logic  tail_takes;
  item_t tail_next;

  always_comb begin
    tail_takes = 1'b0;
    tail_next  = tail_item_q;
    if (merge_hit != '0) tail_next.value = tail_item_q.value ^ merge_value;
    for (int unsigned index = 1; index < CANDIDATES; index++) begin
      if (candidate_valid[index]) begin
        tail_takes = 1'b1;
        tail_next  = candidate[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_takes || merge_hit != '0) tail_item_q <= tail_next;
  end

  // Output
  item_t head_item;
  assign head_item = pop_tail ? tail_item_q : array_q[head_q];

  always_comb begin
    pop_o = '0;
    if (pop) begin
      pop_o.valid = 1'b1;
      pop_o.slot  = head_item.slot;
      pop_o.entry = head_item.entry;
      pop_o.value = head_item.value;
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (bypass[port]) pop_o = push_i[port];
    end
  end

  // Pointers and counts
  logic [LEVEL_W-1:0] level_next;
  assign level_next = level_q + LEVEL_W'(store_count) - LEVEL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(store_count);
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
        if (pop && head_item.slot == SLOT_W'(slot)) begin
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

  // Room for full input in this cycle and the MARGIN after it, by the level the next cycle
  // starts with, because the owner registers it
  assign room_o  = level_next <= LEVEL_W'(ROOM_LEVEL);
  assign level_o = level_q;

`ifndef SYNTHESIS
  // A signal, not a function of push_i, so that the assertion samples it with the others
  logic [PORTS-1:0] assert_push_valid;
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      assert_push_valid[port] = push_i[port].valid;
    end
  end

  logic [LEVEL_W-1:0] assert_slot_sum;
  always_comb begin
    assert_slot_sum = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      assert_slot_sum += slot_count_q[slot];
    end
  end

  // The bypass takes the first update that is left after the merge
  logic [PORTS-1:0] assert_first_push;
  always_comb begin
    assert_first_push = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (level_q == '0 && append[port] && assert_first_push == '0) begin
        assert_first_push = PORTS'(32'd1) << port;
      end
    end
  end

  bypass_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass == assert_first_push && (assert_push_valid & ~offer_i) == '0);

  one_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      bypass
  ) <= 1 && !(pop && |bypass));

  // No update is dropped
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(level_q) + int'(store_count) - int'(pop) <= int'(DEPTH));

  // The array takes every item but the tail one
  int assert_banks;
  int assert_writes;
  int assert_items;
  always_comb begin
    assert_banks  = $countones(bank_write);
    assert_writes = $countones(candidate_write);
    assert_items  = $countones(candidate_valid) - (tail_takes ? 1 : 0);
  end

  array_writes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      assert_banks == assert_writes && assert_writes == assert_items);

  // The array clock is open in every cycle that writes the array
  gate_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write != '0 |-> any_push);

  slot_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_slot_sum == level_q);

  slots_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_item.slot < SLOT_W'(SLOTS));

  single_tail_merge_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(merge_hit) <= 1);
`endif

endmodule
