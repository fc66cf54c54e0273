// Reassembly of the four lanes into frame-aligned line words. Once every lane is in frame
// with its own logical lane, we pick a start position ahead of every lane, let each lane
// FIFO take its words from that position on, and read one word of every lane in each cycle
// in which all four hold one. Deskew lock comes with the first frame whose four MFAS copies
// agree, and any lane error, a skew past the limit or five disagreeing frames drop it.
module dsn_rx_lane_reassembly
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type lane_word_t = dsn_fec_pkg::lane_word_t,
    parameter type lane_status_t = dsn_fec_pkg::lane_status_t,
    parameter type deskew_t = dsn_fec_pkg::deskew_t,
    parameter int unsigned LEVEL_W = 8
) (
    input  logic                                           clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                           enable_i,
    input  lane_word_t   [CFG.line_lanes-1:0]              lane_word_i,
    input  lane_status_t [CFG.line_lanes-1:0]              lane_status_i,
    // lane FIFOs
    output lane_word_t   [CFG.line_lanes-1:0]              push_o,
    output logic                                           flush_o,
    input  lane_word_t   [CFG.line_lanes-1:0]              head_i,
    input  logic         [CFG.line_lanes-1:0][LEVEL_W-1:0] level_i,
    output logic                                           pop_o,
    // to the receive aligner
    output logic                                           word_valid_o,
    output logic         [CFG.word_width-1:0]              word_data_o,
    output logic                                           force_oof_o,
    output deskew_t                                        status_o
);

  localparam int unsigned LANES = CFG.line_lanes;
  localparam int unsigned LANE_BITS = CFG.word_width / LANES;
  localparam int unsigned LANE_FRAME = frame_words(CFG);
  localparam int unsigned POS_W = $clog2(LANE_FRAME);
  localparam int unsigned ID_W = $clog2(LANES);
  localparam int unsigned LANE_FRAME_BITS = LANE_FRAME * CFG.word_width;
  localparam int unsigned MFAS_MISSES = 5;
  localparam int unsigned LIMIT = CFG.skew_limit;
  localparam int unsigned DIFF_W = LEVEL_W + 1;

  // The MFAS copy is byte 6 of a marker word, or the upper half of a lane word too narrow
  // for it at the small proof size
  localparam bit FULL_OVERHEAD = LANE_BITS >= 8 * (OH_MFAS_BYTE + 1);
  localparam int unsigned MFAS_W = FULL_OVERHEAD ? 8 : LANE_BITS / 2;
  localparam int unsigned MFAS_LSB = FULL_OVERHEAD ? 8 * OH_MFAS_BYTE : LANE_BITS / 2;

  typedef logic [POS_W-1:0] position_t;
  typedef logic [MFAS_W-1:0] mfas_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // Row r of the frame begins its overhead in one lane, which marks that logical lane
  function automatic int unsigned row_start(int unsigned row);
    return row * (LANE_FRAME_BITS / CFG.frame_rows);
  endfunction

  function automatic int unsigned marker_row(int unsigned logical);
    for (int unsigned row = 0; row < LANES; row++) begin
      if ((row_start(row) % CFG.word_width) / LANE_BITS == logical) begin
        return row;
      end
    end
    return 0;
  endfunction

  function automatic position_t marker_position(int unsigned logical);
    return position_t'(row_start(marker_row(logical)) / CFG.word_width);
  endfunction

  // Scrambler over the copy, none at the small size
  function automatic mfas_t mfas_key(int unsigned logical);
    return FULL_OVERHEAD ? mfas_t'(LANE_MFAS_KEY[marker_row(logical)]) : '0;
  endfunction

  function automatic position_t step_position(position_t position, int unsigned words);
    return position_t'((32'(position) + words) % LANE_FRAME);
  endfunction

  typedef position_t [LANES-1:0] markers_t;
  typedef mfas_t [LANES-1:0] keys_t;

  function automatic markers_t build_markers();
    markers_t markers;
    for (int unsigned logical = 0; logical < LANES; logical++) begin
      markers[logical] = marker_position(logical);
    end
    return markers;
  endfunction

  function automatic keys_t build_keys();
    keys_t keys;
    for (int unsigned logical = 0; logical < LANES; logical++) begin
      keys[logical] = mfas_key(logical);
    end
    return keys;
  endfunction

  // Last marker of a frame, where the four copies are compared
  function automatic position_t last_marker();
    position_t last;
    last = '0;
    for (int unsigned logical = 0; logical < LANES; logical++) begin
      if (marker_position(logical) > last) begin
        last = marker_position(logical);
      end
    end
    return last;
  endfunction

  localparam markers_t MARKER = build_markers();
  localparam keys_t MFAS_KEY = build_keys();
  localparam position_t LAST_MARKER = last_marker();

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    LOCKED
  } state_e;

  state_e state;
  logic   active;

  assign active = state != IDLE;

  // Lane status, registered
  logic [LANES-1:0]           in_frame;
  logic [LANES-1:0]           slip;
  logic [LANES-1:0][ID_W-1:0] logical_lane;
  logic [LANES-1:0]           logical_seen;
  logic                       distinct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame     <= '0;
      slip         <= '0;
      logical_lane <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        in_frame[lane]     <= lane_status_i[lane].in_frame;
        slip[lane]         <= lane_status_i[lane].slip;
        logical_lane[lane] <= lane_status_i[lane].logical;
      end
    end
  end

  always_comb begin
    logical_seen = '0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      logical_seen[logical_lane[lane]] = 1'b1;
    end
  end

  assign distinct = &logical_seen;

  // Start position that the last word of physical lane 0 gives
  logic      lane0_seen;
  position_t lane0_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane0_seen  <= 1'b0;
      lane0_start <= '0;
    end else if (!lane_status_i[0].in_frame) begin
      lane0_seen <= 1'b0;
    end else if (lane_word_i[0].valid) begin
      lane0_seen  <= 1'b1;
      lane0_start <= step_position(lane_word_i[0].position, LIMIT + 1);
    end
  end

  // Start position and FIFO writes. A lane that leads lane 0 by exactly the limit reaches
  // the start position in the start cycle itself, so that cycle writes too.
  position_t             start_position;
  position_t             wanted_position;
  logic      [LANES-1:0] armed;
  logic                  start;
  logic                  drop;

  assign start = (state == IDLE) && enable_i && (&in_frame) && distinct && lane0_seen;
  assign wanted_position = start ? lane0_start : start_position;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      push_o[lane] = lane_word_i[lane];
      push_o[lane].valid = (active || start) && !drop && lane_word_i[lane].valid
          && (armed[lane] || lane_word_i[lane].position == wanted_position);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_position <= '0;
      armed          <= '0;
    end else if (start) begin
      start_position <= lane0_start;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        armed[lane] <= push_o[lane].valid;
      end
    end else if (!active || drop) begin
      armed <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (push_o[lane].valid) begin
          armed[lane] <= 1'b1;
        end
      end
    end
  end

  // Read one word of every lane
  logic                       all_held;
  logic                       same_position;
  logic [LANES-1:0][ID_W-1:0] lane_of_logical;

  always_comb begin
    all_held      = 1'b1;
    same_position = 1'b1;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      all_held = all_held && head_i[lane].valid;
      if (head_i[lane].position != head_i[0].position) begin
        same_position = 1'b0;
      end
    end
  end

  // The FIFOs are held empty while idle, except in the start cycle, whose words are kept
  assign pop_o   = active && all_held;
  assign flush_o = (!active && !start) || drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_of_logical <= '0;
    end else if (start) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        lane_of_logical[logical_lane[lane]] <= ID_W'(lane);
      end
    end
  end

  // Read stage in logical order, which is also the output
  logic                                 read_valid;
  position_t                            read_position;
  logic      [LANES-1:0][LANE_BITS-1:0] read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= pop_o && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_o) begin
      read_position <= head_i[0].position;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        read_data[lane] <= head_i[lane_of_logical[lane]].data;
      end
    end
  end

  // MFAS copies of the frame being read
  mfas_t [LANES-1:0] copy;
  mfas_t [LANES-1:0] read_copy;
  logic  [LANES-1:0] copy_seen;
  logic  [LANES-1:0] at_marker;
  logic              set_done;
  logic              set_agrees;
  logic  [      2:0] misses;
  logic              mfas_fail;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      read_copy[lane] = read_data[lane][MFAS_LSB+:MFAS_W] ^ MFAS_KEY[lane];
      at_marker[lane] = read_valid && read_position == MARKER[lane];
    end
    set_done   = read_valid && (read_position == LAST_MARKER);
    set_agrees = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!(copy_seen[lane] || at_marker[lane])) begin
        set_done = 1'b0;
      end
      if ((at_marker[lane] ? read_copy[lane] : copy[lane])
          != (at_marker[0] ? read_copy[0] : copy[0])) begin
        set_agrees = 1'b0;
      end
    end
  end

  // Before the lock the four copies of a frame must agree, in lock each copy must match
  // the multiframe count, lane by lane
  mfas_t                  frame_count;
  mfas_t                  agreed;
  logic                   frame_end;
  logic  [LANES-1:0][2:0] lane_misses;
  logic  [LANES-1:0]      lane_miss;
  logic                   set_fail;
  logic                   lane_fail;

  assign agreed    = at_marker[0] ? read_copy[0] : copy[0];
  assign frame_end = read_valid && (32'(read_position) == LANE_FRAME - 1);
  assign set_fail  = state == RUN && set_done && !set_agrees && 32'(misses) == MFAS_MISSES - 1;

  always_comb begin
    lane_fail = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_miss[lane] = state == LOCKED && at_marker[lane] && read_copy[lane] != frame_count;
      if (lane_miss[lane] && 32'(lane_misses[lane]) == MFAS_MISSES - 1) begin
        lane_fail = 1'b1;
      end
    end
  end

  assign mfas_fail = set_fail || lane_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_seen   <= '0;
      misses      <= '0;
      frame_count <= '0;
      lane_misses <= '0;
    end else if (!active || drop) begin
      copy_seen   <= '0;
      misses      <= '0;
      lane_misses <= '0;
    end else begin
      if (read_valid && read_position == LAST_MARKER) begin
        copy_seen <= '0;
        if (set_done && state == RUN) begin
          misses <= set_agrees ? '0 : misses + 1'b1;
        end
      end else begin
        copy_seen <= copy_seen | at_marker;
      end
      // Taken from the agreeing set at the lock, counted on at every frame end after
      if (state == RUN) begin
        frame_count <= agreed;
      end else if (frame_end) begin
        frame_count <= (32'(frame_count) >= CFG.mf_frames - 1) ? '0 : frame_count + 1'b1;
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (state == LOCKED && at_marker[lane]) begin
          lane_misses[lane] <= lane_miss[lane] ? lane_misses[lane] + 1'b1 : '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (at_marker[lane]) begin
        copy[lane] <= read_copy[lane];
      end
    end
  end

  // Skew from the FIFO levels, three stages
  logic  [       2:0] skew_valid;
  diff_t [ LANES-1:0] level_diff;
  diff_t              diff_max;
  diff_t              diff_min;
  diff_t              next_max;
  diff_t              next_min;
  logic  [DIFF_W-1:0] skew;
  logic               skew_over;

  always_comb begin
    next_max = '0;
    next_min = '0;
    for (int lane = 1; lane < int'(LANES); lane++) begin
      if (level_diff[lane] > next_max) begin
        next_max = level_diff[lane];
      end
      if (level_diff[lane] < next_min) begin
        next_min = level_diff[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_valid <= '0;
      level_diff <= '0;
      diff_max   <= '0;
      diff_min   <= '0;
      skew       <= '0;
    end else begin
      skew_valid <= (!active || drop) ? '0 : {skew_valid[1:0], 1'b1};
      for (int lane = 0; lane < int'(LANES); lane++) begin
        level_diff[lane] <= diff_t'({1'b0, level_i[lane]}) - diff_t'({1'b0, level_i[0]});
      end
      diff_max <= next_max;
      diff_min <= next_min;
      skew     <= skew_valid[1] ? DIFF_W'(diff_max - diff_min) : '0;
    end
  end

  assign skew_over = skew_valid[2] && 32'(skew) > LIMIT;

  // Lock and its drop conditions
  logic lane_oof;
  logic lane_slip;
  logic lane_missing;

  assign lane_oof     = active && !(&in_frame);
  assign lane_slip    = active && ((|slip) || (pop_o && !same_position));
  assign lane_missing = active && !distinct;
  assign drop         = lane_oof || lane_slip || lane_missing || mfas_fail || skew_over;

  logic missing_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= IDLE;
      missing_before <= 1'b0;
      status_o       <= '0;
    end else begin
      missing_before <= (state == IDLE) && (&in_frame) && !distinct;

      status_o.lost <= 1'b0;
      status_o.lane_oof <= lane_oof;
      status_o.slip <= lane_slip;
      // Also raised when a duplicate keeps the unit from starting
      status_o.lane_missing <= lane_missing
          || ((state == IDLE) && enable_i && (&in_frame) && !distinct && !missing_before);
      status_o.mfas_mismatch <= mfas_fail;
      status_o.skew_over <= skew_over;

      if (!enable_i || drop) begin
        state         <= IDLE;
        status_o.lost <= state == LOCKED;
      end else if (start) begin
        state <= RUN;
      end else if (state == RUN && set_done && set_agrees) begin
        state <= LOCKED;
      end

      status_o.locked <= (state == LOCKED) && !drop && enable_i;
      status_o.skew   <= SKEW_W'(skew);
      for (int lane = 0; lane < int'(LANES); lane++) begin
        status_o.lane_in_frame[lane]  <= lane_status_i[lane].in_frame;
        status_o.lane_lof[lane]       <= lane_status_i[lane].lof;
        status_o.lane_map_valid[lane] <= lane_status_i[lane].in_frame;
        status_o.lane_logical[lane]   <= lane_status_i[lane].logical;
      end
    end
  end

  // Output stops with the drop and starts with the word after the first agreeing set
  assign word_valid_o = read_valid && state == LOCKED && !drop;
  assign word_data_o  = read_data;
  assign force_oof_o  = enable_i && state != LOCKED;

`ifndef SYNTHESIS
  initial begin
    assert (LANES == 4)
    else $error("the reassembly takes four lanes");
    assert (2 * (LIMIT + 1) < LANE_FRAME)
    else $error("skew limit too large for the lane frame");
    assert ($bits(lane_word_t) == 1 + LANE_BITS + POS_W)
    else $error("lane word type does not match the configuration");
  end

  a_pop_all_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_o |-> &{
    head_i[0].valid, head_i[1].valid, head_i[2].valid, head_i[3].valid
  });

  // Words leave only in lock and only from reads of one position
  a_output_locked :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid_o |-> $past(
      pop_o && same_position && !drop
  ));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_no_push_idle :
    assert property (@(posedge clk) disable iff (!rst_n) state == IDLE && !start |-> !push_o[lane].valid);

    a_same_position_out :
    assert property (@(posedge clk) disable iff (!rst_n)
      pop_o && !drop |-> head_i[lane].position == head_i[0].position);

    // A word that is pushed is never lost to a flush in the same cycle
    a_push_kept :
    assert property (@(posedge clk) disable iff (!rst_n) push_o[lane].valid |-> !flush_o);
  end

  a_map_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) state == LOCKED && !drop |-> distinct);

  a_skew_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(skew));
`endif

endmodule
