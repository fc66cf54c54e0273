// Syndrome store at the formal size, with the store half of the stored-syndrome invariant.
// Every source XORs into a component, so we keep for one watched component the XOR of every
// arrival row, column load, own clear and crossing update sent to it since its slot was last
// cleared. Whenever no update for its set is queued, the stored state must equal that sum.
// The watched slot and component are free and fixed after reset, so this holds for all.
module dsn_syndrome_store_props #(
    parameter int unsigned QUEUE_DEPTH = 16,
    // Arrival rows driven per cycle, the other inputs of the port stay idle
    parameter int unsigned ROWS_DRIVEN = 2,
    // Queue invariants for an induction, left out of a bounded run
    parameter bit INVARIANTS = 1'b1,
    // Watched slot and component for the proof, or -1 to leave them free
    parameter int WATCH_SLOT = -1,
    parameter int WATCH_COMP = -1
) (
    input logic clk,
    input logic rst_n,
    input logic [ROWS_DRIVEN-1:0] row_valid_i,
    input dsn_sched_pkg::tag_t [ROWS_DRIVEN-1:0] row_block_i,
    input logic [ROWS_DRIVEN-1:0][$clog2(dsn_fec_pkg::DSN_CFG_FORMAL.block_size)-1:0] row_index_i,
    input logic [ROWS_DRIVEN-1:0][dsn_fec_pkg::state_width(
dsn_fec_pkg::DSN_CFG_FORMAL
)-1:0] row_state_i,
    input dsn_sched_pkg::slot_t [dsn_sched_pkg::TAGS-1:0] tag_slot_i,
    input logic [dsn_sched_pkg::TAGS-1:0] tag_mapped_i,
    input logic col_valid_i,
    input dsn_sched_pkg::slot_t col_slot_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.block_size-1:0][dsn_fec_pkg::state_width(
dsn_fec_pkg::DSN_CFG_FORMAL
)-1:0] col_state_i,
    input logic clear_valid_i,
    input dsn_sched_pkg::slot_t clear_slot_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0] own_valid_i,
    input dsn_sched_pkg::slot_t [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0] own_slot_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0][$clog2(
dsn_fec_pkg::groups_per_set(dsn_fec_pkg::DSN_CFG_FORMAL)
)-1:0] own_entry_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0][dsn_fec_pkg::state_width(
dsn_fec_pkg::DSN_CFG_FORMAL
)-1:0] own_value_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0] fail_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0][dsn_sched_pkg::UPD_PORTS-1:0] upd_valid_i,
    input dsn_sched_pkg::slot_t [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0][dsn_sched_pkg::UPD_PORTS-1:0] upd_slot_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0][dsn_sched_pkg::UPD_PORTS-1:0][$clog2(
dsn_fec_pkg::groups_per_set(dsn_fec_pkg::DSN_CFG_FORMAL)
)-1:0] upd_entry_i,
    input logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0][dsn_sched_pkg::UPD_PORTS-1:0][dsn_fec_pkg::state_width(
dsn_fec_pkg::DSN_CFG_FORMAL
)-1:0] upd_value_i,
    input dsn_sched_pkg::slot_t arriving_slot_i,
    input dsn_sched_pkg::slot_t watch_slot_i,
    input logic [$clog2(dsn_fec_pkg::DSN_CFG_FORMAL.block_size)-1:0] watch_comp_i,
    output logic [dsn_fec_pkg::DSN_CFG_FORMAL.lanes-1:0] lane_ready_o,
    output logic [dsn_sched_pkg::SLOTS-1:0] slot_busy_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam dsn_cfg_t CFG = DSN_CFG_FORMAL;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUPS = groups_per_set(CFG);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned ROW_W = $clog2(BLOCK);
  localparam int unsigned STATE_BITS = state_width(CFG);

  typedef logic [STATE_BITS-1:0] state_t;

  typedef struct packed {
    logic             valid;
    tag_t             block;
    logic [ROW_W-1:0] row;
    state_t           state;
  } row_t;

  typedef struct packed {
    logic               valid;
    tag_t               block;
    state_t [BLOCK-1:0] state;
  } col_t;

  typedef struct packed {
    logic               valid;
    slot_t              slot;
    logic [GROUP_W-1:0] entry;
    state_t             value;
  } upd_t;

  row_t [ARRIVAL_ROWS-1:0]                   rows;
  col_t                                      col_load;
  upd_t [       LANES-1:0]                   own;
  upd_t [       LANES-1:0][   UPD_PORTS-1:0] upd;
  logic [       LANES-1:0][  STATE_BITS-1:0] read_state;
  logic [       SLOTS-1:0][      GROUPS-1:0] group_nonzero;
  logic [       SLOTS-1:0][      GROUPS-1:0] group_active;
  logic [       SLOTS-1:0][LANES*GROUPS-1:0] comp_nonzero;
  logic                                      queues_empty;
  logic [      LANE_W-1:0]                   watch_lane;
  logic [     GROUP_W-1:0]                   watch_entry;

  assign watch_lane  = watch_comp_i[LANE_W-1:0];
  assign watch_entry = watch_comp_i[ROW_W-1:LANE_W];

  // With a fixed watched component only its lane is driven. The other lanes cannot reach it,
  // and left idle they only allow more clears, so the proof still covers every full run.
  localparam int DRIVEN_LANE = (WATCH_COMP >= 0) ? WATCH_COMP % LANES : -1;

  function automatic logic lane_driven(int unsigned lane);
    return DRIVEN_LANE < 0 || lane == DRIVEN_LANE;
  endfunction

  always_comb begin
    rows = '0;
    for (int unsigned index = 0; index < ROWS_DRIVEN; index++) begin
      rows[index].valid = row_valid_i[index] && lane_driven(32'(row_index_i[index][LANE_W-1:0]));
      rows[index].block = row_block_i[index];
      rows[index].row   = row_index_i[index];
      rows[index].state = row_state_i[index];
    end
    col_load       = '0;
    col_load.valid = col_valid_i;
    col_load.state = col_state_i;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      own[lane].valid = own_valid_i[lane] && lane_driven(lane);
      own[lane].slot  = own_slot_i[lane];
      own[lane].entry = own_entry_i[lane];
      own[lane].value = own_value_i[lane];
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        upd[lane][port].valid = upd_valid_i[lane][port] && lane_driven(lane);
        upd[lane][port].slot  = upd_slot_i[lane][port];
        upd[lane][port].entry = upd_entry_i[lane][port];
        upd[lane][port].value = upd_value_i[lane][port];
      end
    end
  end

  dsn_syndrome_store #(
      .CFG           (CFG),
      .NEAR_DEPTH    (QUEUE_DEPTH),
      .ARRIVING_DEPTH(QUEUE_DEPTH),
      .row_syn_t     (row_t),
      .col_load_t    (col_t),
      .upd_t         (upd_t)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode_i    (1'b0),
      .row_syn_i      (rows),
      .tag_slot_i     (tag_slot_i),
      .tag_mapped_i   (tag_mapped_i),
      .col_load_i     (col_load),
      .col_valid_i    (col_valid_i),
      .col_slot_i     (col_slot_i),
      .clear_valid_i  (clear_valid_i),
      .clear_slot_i   (clear_slot_i),
      .own_i          (own),
      .fail_i         (fail_i),
      .upd_i          (upd),
      .arriving_slot_i(arriving_slot_i),
      .lane_ready_o   (lane_ready_o),
      .read_slot_i    (watch_slot_i),
      .read_entry_i   (watch_entry),
      .read_state_o   (read_state),
      .group_nonzero_o(group_nonzero),
      .group_active_o (group_active),
      .comp_nonzero_o (comp_nonzero),
      .slot_busy_o    (slot_busy_o),
      .queues_empty_o (queues_empty)
  );

  function automatic logic watched(upd_t item);
    return item.valid && item.slot == watch_slot_i && item.entry == watch_entry;
  endfunction

  // Everything sent to the watched component since its slot was cleared. Arrival rows land
  // one cycle after they come in, and a clear in that cycle removes them with the rest.
  state_t expected;
  state_t expected_next;
  state_t row_arriving;
  state_t row_landing;

  always_comb begin
    row_arriving = '0;
    for (int unsigned index = 0; index < ROWS_DRIVEN; index++) begin
      if (row_valid_i[index] && tag_mapped_i[row_block_i[index]]
          && tag_slot_i[row_block_i[index]] == watch_slot_i && row_index_i[index] == watch_comp_i) begin
        row_arriving ^= row_state_i[index];
      end
    end
    expected_next = (clear_valid_i && clear_slot_i == watch_slot_i) ? '0 : expected ^ row_landing;
    if (col_valid_i && col_slot_i == watch_slot_i) begin
      expected_next ^= col_state_i[watch_comp_i];
    end
    if (watched(own[watch_lane])) begin
      expected_next ^= own[watch_lane].value;
    end
    for (int unsigned port = 0; port < UPD_PORTS; port++) begin
      if (watched(upd[watch_lane][port])) begin
        expected_next ^= upd[watch_lane][port].value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected    <= '0;
      row_landing <= '0;
    end else begin
      expected    <= expected_next;
      row_landing <= row_arriving;
    end
  end

  // The stored state is unknown until the first clear of its slot after reset
  logic reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b0;
    end else if (clear_valid_i && clear_slot_i == watch_slot_i) begin
      reset_seen <= 1'b1;
    end
  end

  // Checks
  logic   stored_ok;
  logic   flags_ok;
  state_t stored;

  assign stored    = read_state[watch_lane];
  assign stored_ok = slot_busy_o[watch_slot_i] || stored == expected;
  assign flags_ok  = comp_nonzero[watch_slot_i][watch_comp_i] == (stored != '0);

`ifdef FORMAL
  // The gate model clocks every flop on each cycle, so the flops behind a gate must only
  // change in cycles that open the real one. With a fixed target only its lane is checked,
  // because the others cannot reach it.
  logic [LANES-1:0] gates_ok;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gates
    always_comb begin
      gates_ok[lane] = (u_store.g_lane[lane].u_near_queue.bank_write == '0
          || u_store.g_lane[lane].u_near_queue.any_push)
          && (u_store.g_lane[lane].u_arriving_queue.bank_write == '0
          || u_store.g_lane[lane].u_arriving_queue.any_push);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (!u_store.g_lane[lane].u_lane.slot_written[slot]
            && u_store.g_lane[lane].u_lane.state_next[slot]
            != u_store.g_lane[lane].u_lane.state_q[slot]) begin
          gates_ok[lane] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_driven(lane)) begin
          gates_p : assert (gates_ok[lane]);
        end
      end
    end
  end

  if (INVARIANTS) begin : g_invariants
    // Queue invariants of the watched lane that close the induction. They read the queues' own
    // registers, so they belong to the proof only. Items sit from the head on, and the newest
    // one waits in the tail register instead of the array.
    localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
    localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);

    typedef struct packed {
      slot_t              slot;
      logic [GROUP_W-1:0] entry;
      state_t             value;
    } item_t;

    typedef item_t [QUEUE_DEPTH-1:0] queue_t;

    typedef struct packed {
      queue_t                        items;
      item_t                         tail_item;
      logic [PTR_W-1:0]              head;
      logic [PTR_W-1:0]              tail;
      logic [LEVEL_W-1:0]            level;
      logic [SLOTS-1:0][LEVEL_W-1:0] counts;
    } view_t;

    function automatic item_t queue_item(view_t view, int unsigned offset);
      if (LEVEL_W'(offset + 1) == view.level) begin
        return view.tail_item;
      end
      return view.items[PTR_W'(view.head+PTR_W'(offset))];
    endfunction

    function automatic state_t queue_sum(view_t view);
      state_t sum;
      item_t  item;
      sum = '0;
      for (int unsigned offset = 0; offset < QUEUE_DEPTH; offset++) begin
        item = queue_item(view, offset);
        if (LEVEL_W'(offset) < view.level && item.slot == watch_slot_i
            && item.entry == dsn_sched_pkg::GROUP_W'(watch_entry)) begin
          sum ^= state_t'(item.value);
        end
      end
      return sum;
    endfunction

    // Pointers, level, live entries and the slot counts of one queue. Every slot's count is
    // checked, not only the watched one, so that no count can wrap.
    function automatic logic queue_ok(view_t view);
      logic  [SLOTS-1:0][LEVEL_W-1:0] count;
      logic                           legal;
      item_t                          item;
      count = '0;
      legal = 1'b1;
      for (int unsigned offset = 0; offset < QUEUE_DEPTH; offset++) begin
        item = queue_item(view, offset);
        if (LEVEL_W'(offset) < view.level) begin
          legal &= item.slot < SLOT_W'(SLOTS);
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            if (item.slot == SLOT_W'(slot)) count[slot] += 1'b1;
          end
        end
      end
      return legal && view.counts == count
          && PTR_W'(view.tail - view.head) == PTR_W'(view.level)
          && 32'(view.level) <= QUEUE_DEPTH;
    endfunction

    // A ready seen d cycles ago leaves room for READY_MARGIN + 1 - d more cycles of full
    // input, as the queue proof states it for one queue
    localparam int unsigned READY_MARGIN = 2;
    localparam int unsigned GROWTH = UPD_PORTS - 1;

    logic [LANES-1:0][READY_MARGIN-1:0] seen_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_ready <= '0;
      end else begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          seen_ready[lane] <= {seen_ready[lane][READY_MARGIN-2:0], lane_ready_o[lane]};
        end
      end
    end

    function automatic logic margin_ok(logic ready, logic [READY_MARGIN-1:0] history,
                                       logic [LEVEL_W-1:0] level);
      logic fits;
      fits = !ready || 32'(level) <= QUEUE_DEPTH - (READY_MARGIN + 1) * GROWTH;
      for (int unsigned age = 0; age < READY_MARGIN; age++) begin
        if (history[age] && 32'(level) > QUEUE_DEPTH - (READY_MARGIN - age) * GROWTH) begin
          fits = 1'b0;
        end
      end
      return fits;
    endfunction

    logic   [LANES-1:0] queues_ok;
    state_t [LANES-1:0] queued;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_view
      view_t near;
      view_t arriving;

      always_comb begin
        for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
          near.items[index]     = u_store.g_lane[lane].u_near_queue.array_q[index];
          arriving.items[index] = u_store.g_lane[lane].u_arriving_queue.array_q[index];
        end
        near.tail_item       = u_store.g_lane[lane].u_near_queue.tail_item_q;
        near.head            = u_store.g_lane[lane].u_near_queue.head_q;
        near.tail            = u_store.g_lane[lane].u_near_queue.tail_q;
        near.level           = u_store.g_lane[lane].u_near_queue.level_q;
        near.counts          = u_store.g_lane[lane].u_near_queue.slot_count_q;
        arriving.tail_item   = u_store.g_lane[lane].u_arriving_queue.tail_item_q;
        arriving.head        = u_store.g_lane[lane].u_arriving_queue.head_q;
        arriving.tail        = u_store.g_lane[lane].u_arriving_queue.tail_q;
        arriving.level       = u_store.g_lane[lane].u_arriving_queue.level_q;
        arriving.counts      = u_store.g_lane[lane].u_arriving_queue.slot_count_q;
      end

      assign queued[lane] = queue_sum(near) ^ queue_sum(arriving);
      assign queues_ok[lane] = queue_ok(near) && queue_ok(arriving)
          && margin_ok(lane_ready_o[lane], seen_ready[lane], near.level)
          && margin_ok(lane_ready_o[lane], seen_ready[lane], arriving.level);
    end

    always_comb begin
      if (rst_n) begin
        queues_p : assert (queues_ok[watch_lane]);
        if (reset_seen) begin
          queued_p : assert ((stored ^ expected) == queued[watch_lane]);
        end
      end
    end
  end

  logic              first_cycle = 1'b1;
  slot_t             first_slot;
  logic  [ROW_W-1:0] first_comp;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    first_slot  <= watch_slot_i;
    first_comp  <= watch_comp_i;
  end

  // Only one write to the watched component ever carries a nonzero value. The store moves
  // and merges values by XOR alone and never branches on them, so by linearity this single
  // marked write stands for every value, and it keeps the solver clear of long parity chains.
  logic                   marked;
  logic [ROWS_DRIVEN-1:0] row_marking;
  logic                   col_marking;
  logic                   own_marking;
  logic [  UPD_PORTS-1:0] upd_marking;
  logic                   marking;

  always_comb begin
    for (int unsigned index = 0; index < ROWS_DRIVEN; index++) begin
      row_marking[index] = row_valid_i[index] && tag_mapped_i[row_block_i[index]]
          && tag_slot_i[row_block_i[index]] == watch_slot_i
          && row_index_i[index] == watch_comp_i && row_state_i[index] != '0;
    end
    col_marking = col_valid_i && col_slot_i == watch_slot_i && col_state_i[watch_comp_i] != '0;
    own_marking = watched(own[watch_lane]) && own[watch_lane].value != '0;
    for (int unsigned port = 0; port < UPD_PORTS; port++) begin
      upd_marking[port] = watched(upd[watch_lane][port]) && upd[watch_lane][port].value != '0;
    end
    marking = row_marking != '0 || col_marking || own_marking || upd_marking != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked <= 1'b0;
    end else if (marking) begin
      marked <= 1'b1;
    end
  end

  always_comb begin
    assume ($countones({row_marking, col_marking, own_marking, upd_marking}) <= 1);
    if (marked) begin
      assume (!marking);
    end
  end

  // The scheduler may send updates up to two cycles after a lane last showed ready
  logic [LANES-1:0][1:0] ready_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_history <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        ready_history[lane] <= {ready_history[lane][0], lane_ready_o[lane]};
      end
    end
  end

  // What the scheduler and the arrival unit promise the store. A lane takes one row of each
  // block parity a cycle.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (watch_slot_i == first_slot && watch_comp_i == first_comp);
    end
    assume (watch_slot_i < SLOT_W'(SLOTS));
    if (WATCH_SLOT >= 0) begin
      assume (watch_slot_i == SLOT_W'(WATCH_SLOT));
    end
    if (WATCH_COMP >= 0) begin
      assume (watch_comp_i == ROW_W'(WATCH_COMP));
    end
    assume (arriving_slot_i < SLOT_W'(SLOTS));
    for (int unsigned index = 0; index < ROWS_DRIVEN; index++) begin
      for (int unsigned other = index + 1; other < ROWS_DRIVEN; other++) begin
        if (row_valid_i[index] && row_valid_i[other]
            && row_index_i[index][LANE_W-1:0] == row_index_i[other][LANE_W-1:0]) begin
          assume (row_block_i[index][0] != row_block_i[other][0]);
        end
      end
    end
    if (col_valid_i) begin
      assume (col_slot_i < SLOT_W'(SLOTS));
    end
    if (clear_valid_i) begin
      assume (clear_slot_i < SLOT_W'(SLOTS));
      assume (!slot_busy_o[clear_slot_i]);
    end
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      if (tag_mapped_i[tag]) begin
        assume (tag_slot_i[tag] < SLOT_W'(SLOTS));
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (own_valid_i[lane]) begin
        assume (own_slot_i[lane] < SLOT_W'(SLOTS));
      end
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if (upd_valid_i[lane][port]) begin
          assume (lane_ready_o[lane] || ready_history[lane] != '0);
          assume (upd_slot_i[lane][port] < SLOT_W'(SLOTS));
        end
      end
    end
  end

  always_comb begin
    if (rst_n && reset_seen) begin
      stored_p : assert (stored_ok);
      flags_p : assert (flags_ok);
    end
  end
`else
  default clocking @(posedge clk);
  endclocking

  stored_a :
  assert property (disable iff (!rst_n)
      reset_seen && !slot_busy_o[watch_slot_i] |-> stored == expected);

  flags_a :
  assert property (disable iff (!rst_n)
      reset_seen |-> comp_nonzero[watch_slot_i][watch_comp_i] == (stored != '0));
`endif

endmodule
