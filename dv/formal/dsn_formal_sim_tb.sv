// Simulation run of the formal property wrappers with random stimulus
module dsn_formal_sim_tb;

  import dsn_fec_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned FORMAL_COMP_LEN = comp_len(DSN_CFG_FORMAL);
  localparam int unsigned FULL_COMP_LEN = comp_len(DSN_CFG_FULL);

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus, changed on the falling edge
  logic                                 rst_n;
  logic                                 sync_rst_n;
  bch_req_t                             request;
  logic                                 inject;
  logic     [      1:0]                 formal_count;
  logic     [      1:0]                 full_count;
  logic     [BCH_T-1:0][COMP_POS_W-1:0] formal_position;
  logic     [BCH_T-1:0][COMP_POS_W-1:0] full_position;

  dsn_reset_sync_props #(
      .STAGES(2)
  ) u_sync_two (
      .clk  (clk),
      .rst_n(sync_rst_n)
  );

  dsn_reset_sync_props #(
      .STAGES(3)
  ) u_sync_three (
      .clk  (clk),
      .rst_n(sync_rst_n)
  );

  dsn_bch_decoder_props #(
      .CFG(DSN_CFG_FORMAL)
  ) u_decoder_formal (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_i           (request),
      .inject_i        (inject),
      .error_count_i   (formal_count),
      .error_position_i(formal_position)
  );

  dsn_bch_decoder_props #(
      .CFG(DSN_CFG_FULL)
  ) u_decoder_full (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_i           (request),
      .inject_i        (inject),
      .error_count_i   (full_count),
      .error_position_i(full_position)
  );

  logic              fifo_push_valid;
  logic [WORD_W-1:0] fifo_push_data;
  logic              fifo_pop;

  dsn_tx_client_fifo_props #(
      .DEPTH   (8),
      .PREFETCH(4)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(fifo_push_valid),
      .push_data_i (fifo_push_data),
      .pop_i       (fifo_pop)
  );

  // Lane FIFOs and reassembly. The four lanes carry one line, each late by its own number
  // of cycles, with rare slips, lanes out of frame and corrupted MFAS copies.
  localparam int unsigned LINE_HISTORY = 8;
  localparam int unsigned LANE_FRAME = 5;

  logic        [             3:0]      lane_valid;
  logic        [             3:0]      lane_in_frame;
  logic        [             3:0]      lane_slip;
  logic        [             3:0][1:0] lane_logical;
  logic        [             3:0][2:0] lane_jump;
  logic        [             3:0]      lane_high;
  logic        [LINE_HISTORY-1:0]      line_valid;
  logic        [LINE_HISTORY-1:0][2:0] line_position;
  logic        [LINE_HISTORY-1:0][3:0] line_frame;
  int unsigned                         lane_delay    [4];
  int unsigned                         lane_out_left [4];
  int unsigned                         lane_bad_left [4];
  int unsigned                         deskew_words;
  int unsigned                         deskew_drops;

  dsn_rx_lane_reassembly_props u_reassembly (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_i   (lane_valid),
      .in_frame_i(lane_in_frame),
      .slip_i    (lane_slip),
      .logical_i (lane_logical),
      .jump_i    (lane_jump),
      .high_i    (lane_high)
  );

  task automatic drive_lanes();
    logic [3:0] order;
    if (!rst_n) begin
      // A new lane order and new delays for every run
      order = 4'b0000;
      for (int lane = 0; lane < 4; lane++) begin
        int unsigned pick;
        do begin
          pick = $urandom_range(3);
        end while (order[pick]);
        order[pick] = 1'b1;
        lane_logical[lane] = 2'(pick);
        lane_delay[lane] = $urandom_range(2);
        lane_out_left[lane] = 0;
        lane_bad_left[lane] = 0;
      end
      line_valid = '0;
      line_position = '0;
      line_frame = '0;
    end
    line_valid = {line_valid[LINE_HISTORY-2:0], $urandom_range(4) != 0};
    line_position = {line_position[LINE_HISTORY-2:0], line_position[0]};
    line_frame = {line_frame[LINE_HISTORY-2:0], line_frame[0]};
    if (line_valid[0]) begin
      line_position[0] = (32'(line_position[1]) == LANE_FRAME - 1) ? '0 : line_position[1] + 1'b1;
      line_frame[0] = (line_position[0] == '0) ? line_frame[1] + 1'b1 : line_frame[1];
    end
    for (int lane = 0; lane < 4; lane++) begin
      lane_slip[lane] = 1'b0;
      if ($urandom_range(3999) == 0) begin
        lane_delay[lane] = $urandom_range(2);
        lane_slip[lane]  = 1'b1;
      end
      if ($urandom_range(4999) == 0) begin
        lane_out_left[lane] = $urandom_range(20, 1);
      end
      if ($urandom_range(2999) == 0) begin
        lane_bad_left[lane] = $urandom_range(60, 1);
      end
      lane_in_frame[lane] = lane_out_left[lane] == 0;
      if (lane_out_left[lane] != 0) begin
        lane_out_left[lane]--;
      end
      lane_valid[lane] = line_valid[lane_delay[lane]];
      lane_jump[lane]  = line_position[lane_delay[lane]];
      lane_high[lane]  = line_frame[lane_delay[lane]][0] ^ (lane_bad_left[lane] != 0);
      if (lane_bad_left[lane] != 0) begin
        lane_bad_left[lane]--;
      end
    end
    deskew_words += 32'(u_reassembly.word_valid);
    deskew_drops += 32'(u_reassembly.status.lost);
  endtask

  // Store update queue, window flip queue and departure timing
  localparam int unsigned DEPARTURE_W = 7;

  logic                 [dsn_sched_pkg::UPD_PORTS-1:0]      update_valid;
  dsn_sched_pkg::slot_t [dsn_sched_pkg::UPD_PORTS-1:0]      update_slot;
  logic                 [dsn_sched_pkg::UPD_PORTS-1:0][1:0] update_entry;
  logic                 [dsn_sched_pkg::UPD_PORTS-1:0][0:0] update_value;
  dsn_sched_pkg::slot_t                                     update_watch_slot;
  logic                 [                         1:0]      update_watch_entry;
  logic                                                     update_ready;
  logic                 [                         1:0]      flip_push;
  logic                 [                         1:0][0:0] flip_row;
  logic                 [                         1:0][2:0] flip_bit;
  logic                                                     flip_sc;
  logic                                                     flip_mixed;
  logic                                                     flip_free;
  logic                                                     flip_room;
  logic                                                     flip_sc_idle;
  logic                 [             DEPARTURE_W-1:0]      departure_latency;
  logic                                                     departure_arrival;

  dsn_store_queue_props #(
      .DEPTH  (16),
      .ENTRY_W(2),
      .VALUE_W(1)
  ) u_store_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_i (update_valid),
      .push_slot_i  (update_slot),
      .push_entry_i (update_entry),
      .push_value_i (update_value),
      .watch_slot_i (update_watch_slot),
      .watch_entry_i(update_watch_entry),
      .ready_o      (update_ready)
  );

  dsn_window_rmw_props #(
      .DEPTH (4),
      .PUSHES(2),
      .POPS  (2),
      .ROWS  (2),
      .WIDTH (8)
  ) u_window_rmw (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    (flip_push),
      .push_row_i(flip_row),
      .push_bit_i(flip_bit),
      .push_sc_i (flip_sc),
      .free_i    (flip_free),
      .room_o    (flip_room),
      .sc_idle_o (flip_sc_idle)
  );

  dsn_window_departure_props #(
      .LATENCY_W  (DEPARTURE_W),
      .LATENCY_MIN(64)
  ) u_departure (
      .clk      (clk),
      .rst_n    (rst_n),
      .latency_i(departure_latency),
      .arrival_i(departure_arrival)
  );

  // Syndrome store at the formal size
  localparam dsn_cfg_t STORE_CFG = DSN_CFG_FORMAL;
  localparam int unsigned STORE_LANES = STORE_CFG.lanes;
  localparam int unsigned STORE_LANE_W = $clog2(STORE_LANES);
  localparam int unsigned STORE_BLOCK = STORE_CFG.block_size;
  localparam int unsigned STORE_ROW_W = $clog2(STORE_BLOCK);
  localparam int unsigned STORE_GROUP_W = $clog2(groups_per_set(STORE_CFG));
  localparam int unsigned STORE_STATE_W = state_width(STORE_CFG);
  localparam int unsigned STORE_PORTS = dsn_sched_pkg::UPD_PORTS;

  typedef logic [STORE_STATE_W-1:0] store_state_t;

  logic [1:0] store_row_valid;
  dsn_sched_pkg::tag_t [1:0] store_row_block;
  logic [1:0][STORE_ROW_W-1:0] store_row_index;
  store_state_t [1:0] store_row_state;
  dsn_sched_pkg::slot_t [dsn_sched_pkg::TAGS-1:0] store_tag_slot;
  logic [dsn_sched_pkg::TAGS-1:0] store_tag_mapped;
  logic store_col_valid;
  dsn_sched_pkg::slot_t store_col_slot;
  store_state_t [STORE_BLOCK-1:0] store_col_state;
  logic store_clear_valid;
  dsn_sched_pkg::slot_t store_clear_slot;
  logic [STORE_LANES-1:0] store_own_valid;
  dsn_sched_pkg::slot_t [STORE_LANES-1:0] store_own_slot;
  logic [STORE_LANES-1:0][STORE_GROUP_W-1:0] store_own_entry;
  store_state_t [STORE_LANES-1:0] store_own_value;
  logic [STORE_LANES-1:0] store_fail;
  logic [STORE_LANES-1:0][STORE_PORTS-1:0] store_upd_valid;
  dsn_sched_pkg::slot_t [STORE_LANES-1:0][STORE_PORTS-1:0] store_upd_slot;
  logic [STORE_LANES-1:0][STORE_PORTS-1:0][STORE_GROUP_W-1:0] store_upd_entry;
  store_state_t [STORE_LANES-1:0][STORE_PORTS-1:0] store_upd_value;
  dsn_sched_pkg::slot_t store_arriving_slot;
  dsn_sched_pkg::slot_t store_watch_slot;
  logic [STORE_ROW_W-1:0] store_watch_comp;
  // Arrival unit at the formal size: a word stream with gaps, jumps, flushes and changes of
  // lock and mode. Words come at most one in word_gap cycles, valid follows its announcement
  // by two cycles, and every valid word takes the next window address, as the aligner gives
  // them. Flushes come at random, apart from the jumps and the changes of lock and mode, as
  // the proof allows.
  logic arrival_ahead;
  logic [1:0] arrival_announced;
  logic arrival_valid;
  logic [dsn_formal_pkg::WORD_W-1:0] arrival_data;
  logic [dsn_formal_pkg::ADDR_W-1:0] arrival_addr;
  logic [dsn_formal_pkg::ADDR_W-1:0] arrival_next_addr;
  logic [dsn_formal_pkg::INDEX_W-1:0] arrival_index;
  logic [dsn_formal_pkg::FRAME_W-1:0] arrival_frame;
  logic arrival_locked;
  logic arrival_staircase;
  logic arrival_flush;
  int unsigned arrival_loads;
  int unsigned arrival_since;

  dsn_sc_arrival_props u_arrival (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_i        (arrival_valid),
      .arrival_ahead_i(arrival_ahead),
      .data_i         (arrival_data),
      .addr_i         (arrival_addr),
      .word_index_i   (arrival_index),
      .frame_index_i  (arrival_frame),
      .mf_locked_i    (arrival_locked),
      .staircase_i    (arrival_staircase),
      .mode_unknown_i (1'b0),
      .flush_i        (arrival_flush)
  );

  task automatic drive_arrival();
    if (!rst_n) begin
      arrival_ahead     = 1'b0;
      arrival_announced = '0;
      arrival_valid     = 1'b0;
      arrival_next_addr = '0;
      arrival_flush     = 1'b0;
      arrival_since     = DSN_CFG_FORMAL.word_gap;
      return;
    end
    arrival_valid = arrival_announced[1];
    arrival_since = (arrival_since < DSN_CFG_FORMAL.word_gap) ? arrival_since + 1 : arrival_since;
    arrival_ahead = arrival_since >= DSN_CFG_FORMAL.word_gap && $urandom_range(3) != 0;
    if (arrival_ahead) arrival_since = 1;
    arrival_announced = {arrival_announced[0], arrival_ahead};
    arrival_data = dsn_formal_pkg::WORD_W'($urandom);
    arrival_flush = $urandom_range(499) == 0;
    if ($urandom_range(999) == 0) begin
      arrival_locked = !arrival_locked;
    end
    if ($urandom_range(999) == 0) begin
      arrival_staircase = !arrival_staircase;
    end
    if (arrival_valid) begin
      arrival_addr = arrival_next_addr;
      arrival_next_addr = (arrival_next_addr == dsn_formal_pkg::ADDR_W
                           '(win_words(DSN_CFG_FORMAL) - 1)) ? '0 : arrival_next_addr + 1'b1;
      if ($urandom_range(299) == 0) begin
        arrival_index = dsn_formal_pkg::INDEX_W'($urandom);
        arrival_frame = dsn_formal_pkg::FRAME_W'($urandom);
      end else if (arrival_index == '1) begin
        arrival_index = '0;
        arrival_frame = arrival_frame + 1'b1;
      end else begin
        arrival_index = arrival_index + 1'b1;
      end
    end
  endtask

  logic [STORE_LANES-1:0] store_lane_ready;
  logic [dsn_sched_pkg::SLOTS-1:0] store_slot_busy;

  dsn_syndrome_store_props #(
      .ROWS_DRIVEN(2)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .row_valid_i    (store_row_valid),
      .row_block_i    (store_row_block),
      .row_index_i    (store_row_index),
      .row_state_i    (store_row_state),
      .tag_slot_i     (store_tag_slot),
      .tag_mapped_i   (store_tag_mapped),
      .col_valid_i    (store_col_valid),
      .col_slot_i     (store_col_slot),
      .col_state_i    (store_col_state),
      .clear_valid_i  (store_clear_valid),
      .clear_slot_i   (store_clear_slot),
      .own_valid_i    (store_own_valid),
      .own_slot_i     (store_own_slot),
      .own_entry_i    (store_own_entry),
      .own_value_i    (store_own_value),
      .fail_i         (store_fail),
      .upd_valid_i    (store_upd_valid),
      .upd_slot_i     (store_upd_slot),
      .upd_entry_i    (store_upd_entry),
      .upd_value_i    (store_upd_value),
      .arriving_slot_i(store_arriving_slot),
      .watch_slot_i   (store_watch_slot),
      .watch_comp_i   (store_watch_comp),
      .lane_ready_o   (store_lane_ready),
      .slot_busy_o    (store_slot_busy)
  );

  // Lanes take updates up to two cycles after they last showed ready
  logic [STORE_LANES-1:0][1:0] store_ready_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_ready_history <= '0;
    end else begin
      for (int unsigned lane = 0; lane < STORE_LANES; lane++) begin
        store_ready_history[lane] <= {store_ready_history[lane][0], store_lane_ready[lane]};
      end
    end
  end

  // Slots cleared since reset, whose entries are known
  logic [dsn_sched_pkg::SLOTS-1:0] store_cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_cleared <= '0;
    end else if (store_clear_valid) begin
      store_cleared[store_clear_slot] <= 1'b1;
    end
  end

  // Crossing-update router at the formal size
  localparam int unsigned ROUTE_DEPTH = outstanding(DSN_CFG_FORMAL);
  localparam int unsigned ROUTE_LANES = DSN_CFG_FORMAL.lanes;
  localparam int unsigned ROUTE_FLIPS = DSN_CFG_FORMAL.t;
  localparam int unsigned ROUTE_BLOCK = DSN_CFG_FORMAL.block_size;

  logic route_valid;
  dsn_sched_pkg::slot_t route_slot;
  dsn_sched_pkg::slot_t route_prev;
  dsn_sched_pkg::slot_t route_next;
  logic route_has_prev;
  logic route_has_next;
  logic [1:0] route_group;
  logic [ROUTE_LANES-1:0][ROUTE_FLIPS-1:0] route_offered;
  logic [ROUTE_LANES-1:0][ROUTE_FLIPS-1:0] route_accepted;
  logic [ROUTE_LANES-1:0][ROUTE_FLIPS-1:0][COMP_POS_W-1:0] route_position;
  logic [ROUTE_LANES-1:0] route_ready;
  dsn_sched_pkg::slot_t route_watch_slot;
  logic [3:0] route_watch_comp;

  dsn_sched_route_props #(
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk              (clk),
      .rst_n            (rst_n),
      .result_valid_i   (route_valid),
      .result_slot_i    (route_slot),
      .result_prev_i    (route_prev),
      .result_next_i    (route_next),
      .result_has_prev_i(route_has_prev),
      .result_has_next_i(route_has_next),
      .result_group_i   (route_group),
      .offered_i        (route_offered),
      .accepted_i       (route_accepted),
      .position_i       (route_position),
      .lane_ready_i     (route_ready),
      .watch_slot_i     (route_watch_slot),
      .watch_comp_i     (route_watch_comp),
      .watch_bit_i      (4'd0)
  );

  // Groups within the issue credit, half of them aimed at the watched slot, with neighbours
  // other than their own slot, distinct positions in each lane and vetoes that only clear
  // offered flips
  task automatic drive_route();
    route_valid = 32'(u_route.in_flight) + 1 < ROUTE_DEPTH && $urandom_range(2) == 0;
    route_prev = $urandom_range(1) == 0 ? route_watch_slot :
        dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
    route_next = $urandom_range(1) == 0 ? route_watch_slot :
        dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
    route_slot = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
    route_has_prev = $urandom_range(7) != 0 && route_prev != route_slot;
    route_has_next = $urandom_range(7) != 0 && route_next != route_slot;
    route_group = 2'($urandom);
    for (int unsigned lane = 0; lane < ROUTE_LANES; lane++) begin
      logic [BCH_T-1:0][COMP_POS_W-1:0] picked;
      picked = pick_positions(2 * ROUTE_BLOCK);
      for (int unsigned flip = 0; flip < ROUTE_FLIPS; flip++) begin
        route_position[lane][flip] = picked[flip];
        route_offered[lane][flip]  = $urandom_range(1) == 0;
        route_accepted[lane][flip] = route_offered[lane][flip] && $urandom_range(5) != 0;
        if ($urandom_range(1) == 0) begin
          route_position[lane][flip][3:0] = route_watch_comp;
        end
      end
      if (route_position[lane][0] == route_position[lane][1]) begin
        route_offered[lane][1]  = 1'b0;
        route_accepted[lane][1] = 1'b0;
      end
      route_ready[lane] = $urandom_range(3) != 0;
    end
  endtask

  // Decode sequencer at the formal size, with its results returned a decoder latency after
  // each issue
  localparam dsn_cfg_t ISSUE_CFG = DSN_CFG_FORMAL;
  localparam int unsigned ISSUE_GROUPS = groups_per_set(ISSUE_CFG);
  localparam int unsigned ISSUE_TAGS = dsn_sched_pkg::TAGS;
  localparam int unsigned ISSUE_SLOTS = dsn_sched_pkg::SLOTS;

  dsn_sched_pkg::cycle_t issue_cycle;
  logic issue_period_start;
  dsn_sched_pkg::cycle_t issue_period_cycle;
  dsn_sched_pkg::tag_t issue_newest_tag;
  logic issue_flush;
  logic [3:0] issue_passes;
  logic [3:0] issue_veto_passes;
  logic [ISSUE_TAGS-1:0] issue_rec_valid;
  logic [ISSUE_TAGS-1:0][2:0] issue_rec_block;
  logic [ISSUE_TAGS-1:0] issue_rec_protected;
  logic [ISSUE_TAGS-1:0] issue_rec_sound;
  logic [ISSUE_TAGS-1:0] issue_rec_chain;
  logic [ISSUE_TAGS-1:0] issue_rec_frozen;
  logic [ISSUE_TAGS-1:0] issue_rec_complete;
  dsn_sched_pkg::cycle_t [ISSUE_TAGS-1:0] issue_rec_complete_cycle;
  logic [ISSUE_TAGS-1:0] issue_rec_loaded;
  dsn_sched_pkg::slot_t [ISSUE_TAGS-1:0] issue_tag_slot;
  logic [ISSUE_TAGS-1:0] issue_tag_mapped;
  logic [ISSUE_SLOTS-1:0][ISSUE_GROUPS-1:0] issue_group_nonzero;
  logic [ISSUE_SLOTS-1:0][ISSUE_GROUPS-1:0] issue_group_active;
  logic [ISSUE_SLOTS-1:0] issue_slot_busy;
  logic [BCH_LATENCY-1:0] issue_back_valid;
  dsn_sched_pkg::slot_t [BCH_LATENCY-1:0] issue_back_slot;
  dsn_sched_pkg::slot_t [BCH_LATENCY-1:0] issue_back_prev;
  dsn_sched_pkg::slot_t [BCH_LATENCY-1:0] issue_back_next;
  logic [BCH_LATENCY-1:0] issue_back_has_prev;
  logic [BCH_LATENCY-1:0] issue_back_has_next;

  dsn_sched_issue_props #(
      .CFG(ISSUE_CFG)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cycle_i             (issue_cycle),
      .period_start_i      (issue_period_start),
      .period_cycle_i      (issue_period_cycle),
      .newest_tag_i        (issue_newest_tag),
      .flush_i             (issue_flush),
      .passes_i            (issue_passes),
      .veto_passes_i       (issue_veto_passes),
      .rec_valid_i         (issue_rec_valid),
      .rec_block_i         (issue_rec_block),
      .rec_protected_i     (issue_rec_protected),
      .rec_sound_i         (issue_rec_sound),
      .rec_chain_i         (issue_rec_chain),
      .rec_frozen_i        (issue_rec_frozen),
      .rec_complete_i      (issue_rec_complete),
      .rec_complete_cycle_i(issue_rec_complete_cycle),
      .rec_loaded_i        (issue_rec_loaded),
      .tag_slot_i          (issue_tag_slot),
      .tag_mapped_i        (issue_tag_mapped),
      .group_nonzero_i     (issue_group_nonzero),
      .group_active_i      (issue_group_active),
      .slot_busy_i         (issue_slot_busy),
      .own_done_i          (issue_back_valid[BCH_LATENCY-1]),
      .own_slot_i          (issue_back_slot[BCH_LATENCY-1]),
      .route_done_i        (issue_back_valid[BCH_LATENCY-1]),
      .route_prev_i        (issue_back_prev[BCH_LATENCY-1]),
      .route_next_i        (issue_back_next[BCH_LATENCY-1]),
      .route_has_prev_i    (issue_back_has_prev[BCH_LATENCY-1]),
      .route_has_next_i    (issue_back_has_next[BCH_LATENCY-1]),
      .flip_done_i         (issue_back_valid[BCH_LATENCY-1])
  );

  // Own clears, crossing updates and flips of every issued group come back together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_back_valid <= '0;
    end else begin
      issue_back_valid <= {issue_back_valid[BCH_LATENCY-2:0], u_issue.issue.valid};
    end
  end

  always_ff @(posedge clk) begin
    issue_back_slot     <= {issue_back_slot[BCH_LATENCY-2:0], u_issue.issue.slot};
    issue_back_prev     <= {issue_back_prev[BCH_LATENCY-2:0], u_issue.issue.prev_slot};
    issue_back_next     <= {issue_back_next[BCH_LATENCY-2:0], u_issue.issue.next_slot};
    issue_back_has_prev <= {issue_back_has_prev[BCH_LATENCY-2:0], u_issue.issue.has_prev};
    issue_back_has_next <= {issue_back_has_next[BCH_LATENCY-2:0], u_issue.issue.has_next};
  end

  // Periods of 128 to 191 cycles, each with a new block. The five newest blocks keep their
  // slots from period to period. Block records and the store view change only while the
  // sequencer is idle with nothing in flight, except that set k may complete later. A block shows frozen only while nothing is on
  // its way into its slot, as the sequencer's own assertions ask.
  int unsigned issue_period_left;
  int unsigned issue_slot_base;
  logic [ISSUE_TAGS-1:0] issue_frozen_pick;
  logic [ISSUE_TAGS-1:0] issue_mapped_pick;
  int unsigned issue_busy_left[ISSUE_SLOTS];

  task automatic drive_issue();
    logic settled;
    issue_cycle = issue_cycle + 1'b1;
    issue_period_start = 1'b0;
    if (issue_period_left == 0) begin
      issue_period_start = 1'b1;
      issue_period_cycle = issue_cycle;
      issue_period_left  = $urandom_range(191, 128);
      issue_newest_tag   = issue_newest_tag + 1'b1;
      issue_slot_base    = (issue_slot_base + 1) % ISSUE_SLOTS;
    end else begin
      issue_period_left--;
    end
    issue_flush = $urandom_range(1999) == 0;
    settled = u_issue.idle && u_issue.u_issue.own_token_q == '0
        && u_issue.u_issue.token_q == '0 && issue_back_valid == '0;
    if (settled && $urandom_range(3) == 0) begin
      for (int unsigned tag = 0; tag < ISSUE_TAGS; tag++) begin
        issue_rec_valid[tag] = $urandom_range(7) != 0;
        issue_rec_block[tag] = 3'(tag);
        issue_rec_protected[tag] = $urandom_range(3) != 0;
        issue_rec_sound[tag] = $urandom_range(3) != 0;
        issue_rec_chain[tag] = $urandom_range(7) == 0;
        issue_frozen_pick[tag] = $urandom_range(3) == 0;
        issue_rec_complete[tag] = $urandom_range(3) != 0;
        issue_rec_complete_cycle[tag] = issue_period_cycle +
            dsn_sched_pkg::cycle_t'($urandom_range(20));
        issue_rec_loaded[tag] = $urandom_range(7) != 0;
        issue_mapped_pick[tag] = $urandom_range(7) != 0;
      end
      for (int unsigned slot = 0; slot < ISSUE_SLOTS; slot++) begin
        issue_group_nonzero[slot] = ISSUE_GROUPS'($urandom);
        issue_group_active[slot]  = issue_group_nonzero[slot] & ISSUE_GROUPS'($urandom);
      end
      issue_passes      = 4'($urandom_range(4));
      issue_veto_passes = 4'($urandom_range(2));
    end
    // Set k may complete and become protected while the period runs
    if (!settled && $urandom_range(31) == 0) begin
      issue_rec_complete[issue_newest_tag-1'b1]  = 1'b1;
      issue_rec_loaded[issue_newest_tag-1'b1]    = 1'b1;
      issue_rec_protected[issue_newest_tag-1'b1] = 1'b1;
    end
    // A crossing update sits in the store queues for up to four cycles after the router
    for (int unsigned slot = 0; slot < ISSUE_SLOTS; slot++) begin
      issue_busy_left[slot] = (issue_busy_left[slot] > 0) ? issue_busy_left[slot] - 1 : 0;
      if (issue_back_valid[BCH_LATENCY-1]
          && ((issue_back_has_prev[BCH_LATENCY-1] && issue_back_prev[BCH_LATENCY-1] == slot)
          || (issue_back_has_next[BCH_LATENCY-1] && issue_back_next[BCH_LATENCY-1] == slot))) begin
        issue_busy_left[slot] = $urandom_range(4);
      end
      issue_slot_busy[slot] = issue_busy_left[slot] > 0;
    end
    for (int unsigned tag = 0; tag < ISSUE_TAGS; tag++) begin
      int unsigned distance;
      distance = 32'(3'(issue_newest_tag - 3'(tag)));
      issue_tag_mapped[tag] = distance < ISSUE_SLOTS && issue_mapped_pick[tag];
      issue_tag_slot[tag] = dsn_sched_pkg::slot_t'((issue_slot_base + ISSUE_SLOTS - distance % ISSUE_SLOTS) % ISSUE_SLOTS);
      issue_rec_frozen[tag] = issue_frozen_pick[tag] && !issue_slot_busy[issue_tag_slot[tag]]
          && u_issue.u_issue.own_token_q[issue_tag_slot[tag]] == '0;
    end
  endtask

  // Store stimulus within the scheduler's promises. An own clear carries the entry's
  // present state and meets no other write of its set, rows that land in this cycle
  // included, as the store's own assertions ask. A lane takes one row of each block parity
  // a cycle.
  task automatic drive_store();
    logic [dsn_sched_pkg::SLOTS-1:0] touched;
    store_row_valid = '0;
    for (int unsigned index = 0; index < 2; index++) begin
      store_row_valid[index] = $urandom_range(3) == 0;
      store_row_block[index] = dsn_sched_pkg::tag_t'($urandom);
      store_row_index[index] = STORE_ROW_W'($urandom);
      store_row_state[index] = store_state_t'($urandom);
    end
    if (store_row_index[0][STORE_LANE_W-1:0] == store_row_index[1][STORE_LANE_W-1:0]
        && store_row_block[0][0] == store_row_block[1][0]) begin
      store_row_valid[1] = 1'b0;
    end
    for (int unsigned tag = 0; tag < dsn_sched_pkg::TAGS; tag++) begin
      if ($urandom_range(63) == 0) begin
        store_tag_mapped[tag] = $urandom_range(3) != 0;
        store_tag_slot[tag]   = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
      end
    end
    store_arriving_slot = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
    store_col_valid = $urandom_range(15) == 0;
    store_col_slot = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
    for (int unsigned comp = 0; comp < STORE_BLOCK; comp++) begin
      store_col_state[comp] = store_state_t'($urandom);
    end
    store_clear_slot = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
    store_clear_valid = $urandom_range(31) == 0 && !store_slot_busy[store_clear_slot];
    touched = '0;
    for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
      if (u_store.u_store.row_valid_q[index]) begin
        touched[u_store.u_store.row_q[index].slot] = 1'b1;
      end
    end
    for (int unsigned lane = 0; lane < STORE_LANES; lane++) begin
      for (int unsigned port = 0; port < STORE_PORTS; port++) begin
        store_upd_valid[lane][port] = (store_lane_ready[lane] || store_ready_history[lane] != '0)
            && $urandom_range(5) == 0;
        store_upd_slot[lane][port] =
            dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
        store_upd_entry[lane][port] = STORE_GROUP_W'($urandom);
        store_upd_value[lane][port] = store_state_t'($urandom);
        if (store_upd_valid[lane][port]) begin
          touched[store_upd_slot[lane][port]] = 1'b1;
        end
      end
    end
    if (store_col_valid) begin
      touched[store_col_slot] = 1'b1;
    end
    if (store_clear_valid) begin
      touched[store_clear_slot] = 1'b1;
    end
    for (int unsigned lane = 0; lane < STORE_LANES; lane++) begin
      store_own_slot[lane] = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
      store_own_entry[lane] = STORE_GROUP_W'($urandom);
      store_own_valid[lane] = $urandom_range(7) == 0 && !touched[store_own_slot[lane]] &&
          !store_slot_busy[store_own_slot[lane]] && store_cleared[store_own_slot[lane]];
      store_own_value[lane] = store_entry(lane, store_own_slot[lane], store_own_entry[lane]);
      store_fail[lane] = !store_own_valid[lane] && $urandom_range(7) == 0;
    end
  endtask

  function automatic store_state_t store_entry(int unsigned lane, dsn_sched_pkg::slot_t slot,
                                               logic [STORE_GROUP_W-1:0] entry);
    case (lane)
      0: return u_store.u_store.g_lane[0].u_lane.state_q[slot][entry];
      1: return u_store.u_store.g_lane[1].u_lane.state_q[slot][entry];
      2: return u_store.u_store.g_lane[2].u_lane.state_q[slot][entry];
      default: return u_store.u_store.g_lane[3].u_lane.state_q[slot][entry];
    endcase
  endfunction

  // Distinct positions below a length
  function automatic logic [BCH_T-1:0][COMP_POS_W-1:0] pick_positions(int unsigned length);
    logic [BCH_T-1:0][COMP_POS_W-1:0] position;
    for (int unsigned i = 0; i < BCH_T; i++) begin
      logic unique_position;
      do begin
        position[i] = COMP_POS_W'($urandom_range(length - 1));
        unique_position = 1'b1;
        for (int unsigned j = 0; j < i; j++) begin
          if (position[j] == position[i]) begin
            unique_position = 1'b0;
          end
        end
      end while (!unique_position);
    end
    return position;
  endfunction

  // Response tallies, so a run that never decodes anything fails
  int unsigned formal_corrected;
  int unsigned formal_injected;
  int unsigned full_corrected;
  int unsigned full_injected;
  int unsigned fifo_pops;
  int unsigned update_pops;
  int unsigned flip_drains;
  int unsigned departures;
  int unsigned store_checks;
  int unsigned arrival_counted;
  int unsigned issues;
  int unsigned route_checks;

  task automatic tally(input bch_resp_t response, input logic injected, ref int unsigned corrected,
                       ref int unsigned corrected_injected);
    if (response.valid && response.status == DEC_CORRECTED) begin
      corrected++;
      if (injected) begin
        corrected_injected++;
      end
    end
  endtask

  initial begin
    formal_corrected = 0;
    formal_injected = 0;
    full_corrected = 0;
    full_injected = 0;
    fifo_pops = 0;
    update_pops = 0;
    flip_drains = 0;
    departures = 0;
    store_checks = 0;
    arrival_loads = 0;
    arrival_since = DSN_CFG_FORMAL.word_gap;
    arrival_counted = 0;
    arrival_ahead = 1'b0;
    arrival_announced = '0;
    arrival_valid = 1'b0;
    arrival_data = '0;
    arrival_addr = '0;
    arrival_next_addr = '0;
    arrival_index = '0;
    arrival_frame = '0;
    arrival_locked = 1'b1;
    arrival_staircase = 1'b1;
    arrival_flush = 1'b0;
    issues = 0;
    route_checks = 0;
    route_valid = 1'b0;
    route_slot = '0;
    route_prev = '0;
    route_next = '0;
    route_has_prev = 1'b0;
    route_has_next = 1'b0;
    route_group = '0;
    route_offered = '0;
    route_accepted = '0;
    route_position = '0;
    route_ready = '0;
    route_watch_slot = '0;
    route_watch_comp = '0;
    issue_cycle = '0;
    issue_period_start = 1'b0;
    issue_period_cycle = '0;
    issue_period_left = 0;
    issue_slot_base = 0;
    issue_busy_left = '{default: 0};
    issue_frozen_pick = '0;
    issue_mapped_pick = '0;
    issue_newest_tag = '0;
    issue_flush = 1'b0;
    issue_passes = 4'd2;
    issue_veto_passes = 4'd1;
    issue_rec_valid = '0;
    issue_rec_block = '0;
    issue_rec_protected = '0;
    issue_rec_sound = '0;
    issue_rec_chain = '0;
    issue_rec_frozen = '0;
    issue_rec_complete = '0;
    issue_rec_complete_cycle = '0;
    issue_rec_loaded = '0;
    issue_tag_slot = '0;
    issue_tag_mapped = '0;
    issue_group_nonzero = '0;
    issue_group_active = '0;
    issue_slot_busy = '0;
    update_watch_slot = '0;
    update_watch_entry = '0;
    store_tag_mapped = '0;
    store_tag_slot = '0;
    store_watch_slot = '0;
    store_watch_comp = '0;
    store_row_valid = '0;
    store_row_block = '0;
    store_row_index = '0;
    store_row_state = '0;
    store_col_valid = 1'b0;
    store_col_slot = '0;
    store_col_state = '0;
    store_clear_valid = 1'b0;
    store_clear_slot = '0;
    store_own_valid = '0;
    store_own_slot = '0;
    store_own_entry = '0;
    store_own_value = '0;
    store_fail = '0;
    store_upd_valid = '0;
    store_upd_slot = '0;
    store_upd_entry = '0;
    store_upd_value = '0;
    store_arriving_slot = '0;
    update_valid = '0;
    update_slot = '0;
    update_entry = '0;
    update_value = '0;
    flip_push = '0;
    flip_row = '0;
    flip_bit = '0;
    flip_sc = 1'b1;
    flip_mixed = 1'b0;
    flip_free = 1'b0;
    departure_latency = DEPARTURE_W'(64);
    departure_arrival = 1'b0;
    rst_n = 1'b0;
    sync_rst_n = 1'b0;
    request = '0;
    inject = 1'b0;
    formal_count = '0;
    full_count = '0;
    formal_position = '0;
    full_position = '0;
    fifo_push_valid = 1'b0;
    fifo_push_data = '0;
    fifo_pop = 1'b0;
    lane_valid = '0;
    lane_in_frame = '0;
    lane_slip = '0;
    lane_logical = '0;
    lane_jump = '0;
    lane_high = '0;
    deskew_words = 0;
    deskew_drops = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      tally(u_decoder_formal.response, u_decoder_formal.history_inject[BCH_LATENCY-1],
            formal_corrected, formal_injected);
      tally(u_decoder_full.response, u_decoder_full.history_inject[BCH_LATENCY-1], full_corrected,
            full_injected);

      // Resets, rare for the decoder and frequent for the synchronizer
      if (cycle < 3) begin
        rst_n = 1'b0;
      end else if ($urandom_range(4999) == 0) begin
        rst_n = 1'b0;
      end else if (!rst_n && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
      end
      sync_rst_n = ($urandom_range(7) == 0) ? ~sync_rst_n : sync_rst_n;

      // Requests: random states, zero states and injected patterns
      request.valid = $urandom_range(3) != 0;
      request.tag = DEC_TAG_W'($urandom);
      request.syndrome = BCH_SYN_W'({$urandom, $urandom});
      request.parity = 2'($urandom);
      if ($urandom_range(15) == 0) begin
        request.syndrome = '0;
        request.parity   = '0;
      end
      inject = $urandom_range(1) == 0;
      formal_position = pick_positions(FORMAL_COMP_LEN);
      full_position = pick_positions(FULL_COMP_LEN);
      // FIFO words carry their sequence number, pops only with a head
      fifo_push_valid = $urandom_range(2) != 0;
      fifo_push_data = WORD_W'(u_fifo.push_count);
      fifo_pop = u_fifo.head_valid && $urandom_range(3) != 0;
      fifo_pops += 32'(fifo_pop);

      // Updates only while the lane is ready, flips only with room, L only in reset
      update_pops += 32'(u_store_queue.pop.valid);
      for (int unsigned port = 0; port < dsn_sched_pkg::UPD_PORTS; port++) begin
        update_valid[port] = update_ready && $urandom_range(2) == 0;
        update_slot[port]  = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
        update_entry[port] = 2'($urandom);
        update_value[port] = 1'($urandom);
      end
      if (!rst_n) begin
        update_watch_slot  = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
        update_watch_entry = 2'($urandom);
        store_watch_slot   = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
        store_watch_comp   = STORE_ROW_W'($urandom);
      end
      store_checks += 32'(u_store.reset_seen && !store_slot_busy[store_watch_slot]
          && u_store.expected != '0);
      drive_store();
      arrival_loads += 32'(u_arrival.col_load.valid && u_arrival.col_load.state != '0);
      arrival_counted += 32'(u_arrival.rows[0].valid);
      drive_arrival();
      issues += 32'(u_issue.issue.valid);
      drive_issue();
      route_checks += 32'(u_route.empty && u_route.sent_sum != '0);
      if (!rst_n) begin
        route_watch_slot = dsn_sched_pkg::slot_t'($urandom_range(dsn_sched_pkg::SLOTS - 1));
        route_watch_comp = 4'($urandom);
      end
      drive_route();
      // Half the runs between resets push staircase flips only, the others mix in RS flips
      flip_drains += 32'(flip_sc_idle && !u_window_rmw.rs_seen && u_window_rmw.expected != '0);
      if (!rst_n) begin
        flip_mixed = $urandom_range(1) == 0;
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        flip_push[lane] = flip_room && $urandom_range(3) == 0;
        flip_row[lane]  = 1'($urandom);
        flip_bit[lane]  = 3'($urandom);
      end
      flip_sc   = !flip_mixed || $urandom_range(1) == 0;
      flip_free = $urandom_range(2) != 0;
      drive_lanes();
      departures += 32'(u_departure.due);
      if (!rst_n) begin
        departure_latency = DEPARTURE_W'($urandom_range(127, 64));
      end
      departure_arrival = $urandom_range(1) == 0;

      formal_count = 2'($urandom_range(DSN_CFG_FORMAL.t));
      full_count = 2'($urandom_range(DSN_CFG_FULL.t));
    end

    $display("formal size: %0d corrected, %0d of them injected", formal_corrected, formal_injected);
    $display("full size: %0d corrected, %0d of them injected", full_corrected, full_injected);
    $display("client FIFO: %0d pops", fifo_pops);
    $display("store queue: %0d pops, window flips: %0d drains, departures: %0d", update_pops,
             flip_drains, departures);
    $display("syndrome store: %0d nonzero settled checks", store_checks);
    $display("arrival unit: %0d rows, %0d column loads", arrival_counted, arrival_loads);
    $display("decode sequencer: %0d issued groups", issues);
    $display("router: %0d settled checks with a nonzero sum", route_checks);
    $display("lane reassembly: %0d words out, %0d drops of lock", deskew_words, deskew_drops);
    if (formal_injected == 0 || full_injected == 0 || formal_corrected == formal_injected
        || fifo_pops == 0 || update_pops == 0 || flip_drains == 0 || departures == 0
        || store_checks == 0 || issues == 0 || arrival_loads == 0
        || route_checks == 0 || deskew_words == 0 || deskew_drops == 0) begin
      $error("formal wrappers: stimulus did not reach corrected responses");
    end
    $finish;
  end

endmodule
