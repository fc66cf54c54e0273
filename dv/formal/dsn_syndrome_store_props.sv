// Syndrome store at the formal size, with the store half of the stored-syndrome invariant.
// Every source XORs into a component, so we keep for one watched component the XOR of every
// arrival row, column load, own clear and crossing update sent to it since its slot was last
// cleared. Whenever no update for its set is queued, the stored state must equal that sum.
// The watched slot and component are free and fixed after reset, so this holds for all.
module dsn_syndrome_store_props #(
    // Queue depths as the decode core builds them at this size
    parameter int unsigned NEAR_DEPTH = dsn_fec_pkg::near_depth(dsn_fec_pkg::DSN_CFG_FORMAL),
    parameter int unsigned ARRIVING_DEPTH = dsn_fec_pkg::arriving_depth(
        dsn_fec_pkg::DSN_CFG_FORMAL
    ),
    // Arrival rows driven per cycle: one for each parity lane of a word, as the arrival unit
    // promises at the border. The other inputs of the port stay idle.
    parameter int unsigned ROWS_DRIVEN = dsn_sc_seg_pkg::sc_lanes(dsn_fec_pkg::DSN_CFG_FORMAL),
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

  typedef struct packed {
    logic valid;
    tag_t block;
  } event_t;

  row_t   [ARRIVAL_ROWS-1:0]                   rows;
  col_t                                        col_load;
  event_t                                      complete;
  col_t                                        border_load;
  upd_t   [       LANES-1:0]                   own;
  upd_t   [       LANES-1:0][   UPD_PORTS-1:0] upd;
  logic   [       LANES-1:0][  STATE_BITS-1:0] read_state;
  logic   [       SLOTS-1:0][      GROUPS-1:0] group_nonzero;
  logic   [       SLOTS-1:0][      GROUPS-1:0] group_active;
  logic   [       SLOTS-1:0][LANES*GROUPS-1:0] comp_nonzero;
  logic                                        queues_empty;
  logic   [      LANE_W-1:0]                   watch_lane;
  logic   [     GROUP_W-1:0]                   watch_entry;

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
    col_load          = '0;
    col_load.valid    = col_valid_i;
    col_load.state    = col_state_i;
    // The store reads only the states of the load and takes no completion, so the border
    // checker sees neither
    complete          = '0;
    border_load       = col_load;
    border_load.valid = 1'b0;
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
      .NEAR_DEPTH    (NEAR_DEPTH),
      .ARRIVING_DEPTH(ARRIVING_DEPTH),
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

  // What the arrival unit and the scheduler promise the store, from the border checkers that
  // their own proofs assert
  dsn_border_arrival_store #(
      .CFG        (CFG),
      .row_syn_t  (row_t),
      .col_load_t (col_t),
      .blk_event_t(event_t),
      .ROLE       (dsn_link_pkg::LINK_RECEIVER),
      .ROW_INPUTS (ROWS_DRIVEN),
      .LOAD_LAG   (1)
  ) u_arrival_border (
      .clk     (clk),
      .rst_n   (rst_n),
      .row_syn (rows),
      .col_load(border_load),
      .complete(complete)
  );

  dsn_border_sched_store #(
      .CFG  (CFG),
      .upd_t(upd_t),
      .ROLE (dsn_link_pkg::LINK_RECEIVER)
  ) u_sched_border (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_slot     (tag_slot_i),
      .tag_mapped   (tag_mapped_i),
      .col_valid    (col_valid_i),
      .col_slot     (col_slot_i),
      .clear_valid  (clear_valid_i),
      .clear_slot   (clear_slot_i),
      .own          (own),
      .upd          (upd),
      .arriving_slot(arriving_slot_i),
      .lane_ready   (lane_ready_o),
      .slot_busy    (slot_busy_o)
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
  // Set once the single nonzero write to the watched component has come
  logic marked;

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

  logic driven_gates_ok;

  always_comb begin
    driven_gates_ok = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_driven(lane) && !gates_ok[lane]) driven_gates_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      gates_p : assert (driven_gates_ok);
    end
  end

  if (INVARIANTS) begin : g_invariants
    // The lane's two queues are proved on their own (dsn_store_queue_props): while a queue
    // does not flag the watched set busy, it has popped everything pushed to the watched
    // target. We take that as an assumption here and keep, instead of the queue contents, the
    // XOR of what each queue of the watched lane took in and gave out for the target.
    localparam int unsigned READY_MARGIN = 2;

    function automatic state_t watched_sum(upd_t [UPD_PORTS-1:0] ports);
      state_t sum;
      sum = '0;
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if (watched(ports[port])) sum ^= ports[port].value;
      end
      return sum;
    endfunction

    state_t [LANES-1:0] near_owed;
    state_t [LANES-1:0] arriving_owed;
    logic   [LANES-1:0] queue_terms_ok;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_queue
      state_t                  near_in;
      state_t                  near_out;
      state_t                  arriving_in;
      state_t                  arriving_out;
      logic   [READY_MARGIN:0] near_room_seen;
      logic   [READY_MARGIN:0] arriving_room_seen;
      logic                    near_pushed;
      logic                    arriving_pushed;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          near_in            <= '0;
          near_out           <= '0;
          arriving_in        <= '0;
          arriving_out       <= '0;
          near_room_seen     <= '0;
          arriving_room_seen <= '0;
        end else begin
          near_in <= near_in ^ watched_sum(u_store.g_lane[lane].near_push);
          near_out <= near_out ^ (watched(
              u_store.g_lane[lane].near_pop
          ) ? u_store.g_lane[lane].near_pop.value : '0);
          arriving_in <= arriving_in ^ watched_sum(u_store.g_lane[lane].arriving_push);
          arriving_out <= arriving_out ^ (watched(
              u_store.g_lane[lane].arriving_pop
          ) ? u_store.g_lane[lane].arriving_pop.value : '0);
          near_room_seen <= {near_room_seen[READY_MARGIN-1:0], u_store.g_lane[lane].near_room};
          arriving_room_seen <= {
            arriving_room_seen[READY_MARGIN-1:0], u_store.g_lane[lane].arriving_room
          };
        end
      end

      always_comb begin
        near_pushed     = 1'b0;
        arriving_pushed = 1'b0;
        for (int unsigned port = 0; port < UPD_PORTS; port++) begin
          near_pushed |= u_store.g_lane[lane].near_push[port].valid;
          arriving_pushed |= u_store.g_lane[lane].arriving_push[port].valid;
        end
      end

      assign near_owed[lane] = near_in ^ near_out;
      assign arriving_owed[lane] = arriving_in ^ arriving_out;

      // The queue proof pushes only within the margin of the queue's own registered room. The
      // lane ready is the registered room of both queues, which ties the two histories.
      logic ready_ties;

      always_comb begin
        ready_ties = !lane_ready_o[lane] || (near_room_seen[0] && arriving_room_seen[0]);
        for (int unsigned age = 0; age < READY_MARGIN; age++) begin
          if (u_sched_border.ready_history[lane][age]
              && !(near_room_seen[age+1] && arriving_room_seen[age+1])) begin
            ready_ties = 1'b0;
          end
        end
      end

      assign queue_terms_ok[lane] = ready_ties && (!near_pushed || near_room_seen != '0)
          && (!arriving_pushed || arriving_room_seen != '0);
    end

    // Rows on their way into the lanes, as the wrapper adds them a cycle late
    state_t landing;
    logic   landing_ok;

    always_comb begin
      landing    = '0;
      landing_ok = 1'b1;
      for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
        if (u_store.row_valid_q[index]) begin
          if (index >= ROWS_DRIVEN || u_store.row_q[index].slot >= SLOT_W'(SLOTS)) begin
            landing_ok = 1'b0;
          end
          if (u_store.row_q[index].slot == watch_slot_i
              && u_store.row_q[index].row == watch_comp_i) begin
            landing ^= u_store.row_q[index].state;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (!u_store.near_busy[watch_lane][watch_slot_i]) begin
          near_idle_m : assume (near_owed[watch_lane] == '0);
        end
        if (!u_store.arriving_busy[watch_lane][watch_slot_i]) begin
          arriving_idle_m : assume (arriving_owed[watch_lane] == '0);
        end
        queue_terms_p : assert (queue_terms_ok[watch_lane]);
        landing_p : assert (landing_ok && landing == row_landing);
        if (reset_seen) begin
          owed_p :
          assert ((stored ^ expected) == (near_owed[watch_lane] ^ arriving_owed[watch_lane]));
        end
      end
    end
  end

  // Not vacuous: the watched component holds a value that waited in a queue, a nonzero row,
  // and a lane that filled its queues past the ready level
  logic [LANES-1:0] queued_pop;
  logic             queued_seen;
  logic             row_seen;
  logic             ready_seen;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cover
    assign queued_pop[lane] = (watched(
        u_store.g_lane[lane].near_pop
    ) && u_store.g_lane[lane].near_pop.value != '0 && u_store.near_level[lane] != '0) || (watched(
        u_store.g_lane[lane].arriving_pop
    ) && u_store.g_lane[lane].arriving_pop.value != '0 && u_store.arriving_level[lane] != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_seen <= 1'b0;
      row_seen    <= 1'b0;
      ready_seen  <= 1'b0;
    end else begin
      if (queued_pop[watch_lane]) queued_seen <= 1'b1;
      if (row_landing != '0) row_seen <= 1'b1;
      if (lane_ready_o[watch_lane]) ready_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && reset_seen) begin
      queued_c : cover (queued_seen && !slot_busy_o[watch_slot_i] && stored != '0);
      row_c : cover (row_seen && !slot_busy_o[watch_slot_i] && stored != '0);
      filled_c : cover (ready_seen && !lane_ready_o[watch_lane]);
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

  // The watched target stays fixed after reset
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
