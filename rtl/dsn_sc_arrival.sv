// Arrival syndromes of the staircase receive stream. Each word's information
// segments are summed per slot and held until the slot's parity lane arrives, which
// completes the row half of that component. Each bit also adds its column weight to
// the column accumulator of its block, and a complete block hands the column half of
// the next set to the store. Words only count in multiframe lock and staircase mode.
module dsn_sc_arrival
  import dsn_fec_pkg::*;
  import dsn_sc_seg_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type row_syn_t = dsn_fec_pkg::row_syn_t,
    parameter type col_load_t = dsn_fec_pkg::col_load_t,
    parameter type blk_event_t = dsn_fec_pkg::blk_event_t
) (
    input  logic                          clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_n,
    // verilator lint_on SYNCASYNCNET
    // The window address is not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  rx_word_t                      word_i,
    // verilator lint_on UNUSEDSIGNAL
    output row_syn_t   [ARRIVAL_ROWS-1:0] row_syn_o,
    output col_load_t                     col_load_o,
    output blk_event_t                    complete_o
);

  // Cycles from word_i to every output
  localparam int unsigned LATENCY = 4;
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned LAST_ROW = BLOCK - 1;
  localparam int unsigned CHECK_LOW = 0;
  localparam int unsigned CHECK_HIGH = 1;
  localparam int unsigned WORDS_PER_FRAME = frame_words(CFG);
  localparam int unsigned FRAMES = CFG.mf_frames;
  localparam int unsigned INDEX_W = $clog2(WORDS_PER_FRAME);
  localparam int unsigned FRAME_W = $clog2(FRAMES);
  localparam int unsigned SC_SEGMENTS = sc_segments(CFG);
  localparam int unsigned SC_LANES = sc_lanes(CFG);
  localparam int unsigned SC_LANE_DEPTH = sc_lane_depth(CFG);
  localparam int unsigned SC_LANE_W = sc_width(SC_LANES);
  localparam int unsigned SC_LANE_DEPTH_W = sc_width(SC_LANE_DEPTH);
  localparam int unsigned SC_SLOT_W = sc_slot_w(CFG);
  localparam int unsigned SC_ROW_W = sc_row_w(CFG);
  localparam int unsigned SC_BLOCK_NUM_W = sc_block_num_w(CFG);
  localparam int unsigned SC_SYN_W = syn_width(CFG);
  // Only the first two segments of a word can close a slot
  localparam int unsigned CLOSES = (SC_SEGMENTS < 2) ? SC_SEGMENTS : 2;
  // At the formal size a slot closes in the word that carries its parity, so the lane takes
  // the information sum straight from the close instead of from the buffer
  localparam bit CLOSE_TO_LANE = sc_parity_distance(CFG) == 0;

  typedef logic [SC_SYN_W-1:0] syn_t;

  // Column entry: the syndromes from bit 0 up, then the column parity
  typedef logic [SC_SYN_W:0] column_t;

  // Information bits of one slot inside a word
  typedef struct packed {
    logic                      valid;
    logic                      first;   // holds column 0
    logic                      last;    // holds the last information column
    logic [SC_SLOT_W-1:0]      slot;    // slot in the frame
    logic [SC_ROW_W-1:0]       row;
    logic [SC_BLOCK_NUM_W-1:0] block;   // block number in the multiframe
    logic                      parity;  // XOR of the bits
    syn_t                      syn;     // row-half syndromes of the bits
    syn_t                      weight;  // column-half syndromes of one bit of this row
  } segment_t;

  // Parity bits of one slot, one lane of a word
  typedef struct packed {
    logic                      valid;
    logic [SC_SLOT_W-1:0]      slot;
    logic [SC_ROW_W-1:0]       row;
    logic [SC_BLOCK_NUM_W-1:0] block;
    logic [1:0]                check;   // the two check bits, from the low one
    logic                      parity;  // XOR of the BCH parity bits
    syn_t                      syn;     // row-half syndromes of the BCH parity bits
    syn_t                      weight;
  } lane_t;

  typedef struct packed {
    logic flush;
    logic broken;  // a valid word that does not count
    logic jump;    // a counted word that does not follow the last valid word
  } side_t;

  typedef struct packed {
    logic parity;
    syn_t syn;
  } info_t;

  typedef struct packed {
    logic                 valid;
    logic [SC_SLOT_W-1:0] slot;
    logic                 parity;
    syn_t                 syn;
  } carry_t;

  function automatic logic [SC_LANE_W-1:0] lane_of(logic [SC_SLOT_W-1:0] slot);
    return SC_LANE_W'(slot_lane(CFG, 32'(slot)));
  endfunction

  function automatic logic [SC_LANE_DEPTH_W-1:0] depth_of(logic [SC_SLOT_W-1:0] slot);
    return SC_LANE_DEPTH_W'(slot_depth(CFG, 32'(slot)));
  endfunction

  if (ARRIVAL_ROWS < SC_LANES) begin : g_rows_check
    $error("one row syndrome output per parity lane");
  end

  // Word order check. A word lost in lock would otherwise join two unrelated halves of
  // one slot, so we drop partial state as at a flush.
  logic               last_seen_q;
  logic [INDEX_W-1:0] last_word_q;
  logic [FRAME_W-1:0] last_frame_q;
  logic               follows;

  always_comb begin
    if (last_word_q == INDEX_W'(WORDS_PER_FRAME - 1)) begin
      follows = (word_i.word_index == '0)
          && (word_i.frame_index == ((last_frame_q == FRAME_W'(FRAMES - 1)) ? '0
          : last_frame_q + 1'b1));
    end else begin
      follows = (word_i.word_index == last_word_q + 1'b1) && (word_i.frame_index == last_frame_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_q  <= 1'b0;
      last_word_q  <= '0;
      last_frame_q <= '0;
    end else if (word_i.valid) begin
      last_seen_q  <= 1'b1;
      last_word_q  <= word_i.word_index;
      last_frame_q <= word_i.frame_index;
    end
  end

  // Segment syndromes
  logic                                  counts;
  side_t                                 side_in;
  logic                                  seg_valid;
  side_t                                 side;
  segment_t [SC_SEGMENTS-1:0]            segment;
  lane_t    [   SC_LANES-1:0]            lane;
  logic     [            1:0]            block_start;
  column_t  [            1:0][BLOCK-1:0] seg_column;

  assign counts         = word_i.mf_locked && (word_i.mode == MODE_STAIRCASE);
  assign side_in.flush  = word_i.flush;
  assign side_in.broken = word_i.valid && !counts;
  assign side_in.jump   = word_i.valid && counts && last_seen_q && !follows;

  dsn_sc_seg_syndrome #(
      .CFG(CFG),
      .side_t(side_t),
      .segment_t(segment_t),
      .lane_t(lane_t),
      .LANE_COLUMNS(1'b1)
  ) u_seg_syndrome (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(word_i.valid && counts),
      .data_i(word_i.data),
      .word_index_i(word_i.word_index),
      .frame_index_i(word_i.frame_index),
      .side_i(side_in),
      .valid_o(seg_valid),
      .side_o(side),
      .segment_o(segment),
      .lane_o(lane),
      .block_start_o(block_start),
      .column_o(seg_column)
  );

  // A flush or a word that does not count drops all partial state before the word
  logic discard;

  assign discard = side.flush || side.broken || side.jump;

  // Slot information sums, placed by parity lane
  carry_t                                   carry_q;
  info_t  [SC_LANES-1:0][SC_LANE_DEPTH-1:0] info_q;
  logic   [SC_LANES-1:0][SC_LANE_DEPTH-1:0] info_ok_q;
  logic   [  CLOSES-1:0]                    close;
  logic   [  CLOSES-1:0]                    close_ok;
  info_t  [  CLOSES-1:0]                    close_info;

  always_comb begin
    for (int unsigned k = 0; k < CLOSES; k++) begin
      close[k]             = seg_valid && segment[k].valid && segment[k].last;
      close_info[k].syn    = segment[k].syn;
      close_info[k].parity = segment[k].parity;
      close_ok[k]          = 1'b1;
      if (!segment[k].first) begin
        close_info[k].syn    = segment[k].syn ^ carry_q.syn;
        close_info[k].parity = segment[k].parity ^ carry_q.parity;
        close_ok[k]          = carry_q.valid && !discard && (carry_q.slot == segment[k].slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else begin
      if (discard) begin
        carry_q.valid <= 1'b0;
      end
      if (seg_valid) begin
        carry_q.valid <= 1'b0;
        for (int unsigned k = 0; k < SC_SEGMENTS; k++) begin
          if (segment[k].valid && !segment[k].last) begin
            carry_q.valid  <= 1'b1;
            carry_q.slot   <= segment[k].slot;
            carry_q.parity <= segment[k].parity;
            carry_q.syn    <= segment[k].syn;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < CLOSES; k++) begin
      if (close[k]) begin
        info_q[lane_of(segment[k].slot)][depth_of(segment[k].slot)] <= close_info[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_ok_q <= '0;
    end else begin
      if (discard) begin
        info_ok_q <= '0;
      end
      for (int unsigned l = 0; l < SC_LANES; l++) begin
        if (lane[l].valid) begin
          info_ok_q[l][depth_of(lane[l].slot)] <= 1'b0;
        end
      end
      for (int unsigned k = 0; k < CLOSES; k++) begin
        if (close[k]) begin
          info_ok_q[lane_of(segment[k].slot)][depth_of(segment[k].slot)] <= close_ok[k];
        end
      end
    end
  end

  // Row halves, one per parity lane
  row_syn_t [ARRIVAL_ROWS-1:0] row_syn;

  always_comb begin
    row_syn = '0;
    for (int unsigned l = 0; l < SC_LANES; l++) begin
      info_t info;
      logic  info_ok;
      info = info_q[l][depth_of(lane[l].slot)];
      info_ok = info_ok_q[l][depth_of(lane[l].slot)] && !discard;
      if (CLOSE_TO_LANE) begin
        for (int unsigned k = 0; k < CLOSES; k++) begin
          if (close[k] && (segment[k].slot == lane[l].slot)) begin
            info    = close_info[k];
            info_ok = close_ok[k];
          end
        end
      end
      row_syn[l].valid = lane[l].valid && info_ok;
      row_syn[l].block = lane[l].block[BLOCK_TAG_W-1:0];
      row_syn[l].row = lane[l].row;
      row_syn[l].state = {
        info.parity ^ lane[l].parity ^ lane[l].check[CHECK_HIGH],
        lane[l].check[CHECK_LOW],
        info.syn ^ lane[l].syn
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_syn_o <= '0;
    end else begin
      row_syn_o <= row_syn;
    end
  end

  // Column accumulators, one per block number parity. A block clears its own at row 0.
  column_t [1:0][BLOCK-1:0] column_q;

  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned c = 0; c < BLOCK; c++) begin
        column_q[g][c] <= (block_start[g] ? '0 : column_q[g][c]) ^ seg_column[g][c];
      end
    end
  end

  // Blocks whose every word counted since their row 0
  logic [            1:0] block_ok_q;
  logic [            1:0] block_ok;
  logic                   last_row;
  logic [BLOCK_TAG_W-1:0] last_row_block;
  logic                   last_row_buffer;
  logic                   complete_valid_q;
  logic [BLOCK_TAG_W-1:0] complete_block_q;
  logic                   complete_buffer_q;

  always_comb begin
    last_row        = 1'b0;
    last_row_block  = '0;
    last_row_buffer = 1'b0;
    for (int unsigned l = 0; l < SC_LANES; l++) begin
      if (lane[l].valid && (lane[l].row == SC_ROW_W'(LAST_ROW))) begin
        last_row        = 1'b1;
        last_row_block  = lane[l].block[BLOCK_TAG_W-1:0];
        last_row_buffer = lane[l].block[0];
      end
    end
    block_ok = discard ? '0 : block_ok_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_ok_q        <= '0;
      complete_valid_q  <= 1'b0;
      complete_block_q  <= '0;
      complete_buffer_q <= 1'b0;
    end else begin
      for (int unsigned g = 0; g < 2; g++) begin
        if (block_start[g]) begin
          block_ok_q[g] <= 1'b1;
        end else if (last_row && (last_row_buffer == 1'(g))) begin
          block_ok_q[g] <= 1'b0;
        end else begin
          block_ok_q[g] <= block_ok[g];
        end
      end
      complete_valid_q <= last_row && block_ok[last_row_buffer];
      if (last_row) begin
        complete_block_q  <= last_row_block;
        complete_buffer_q <= last_row_buffer;
      end
    end
  end

  assign complete_o.valid = complete_valid_q;
  assign complete_o.block = complete_block_q;

  // Column half of the next set, read from the finished accumulator a cycle after the
  // completion. The scheduler maps the load from the completion, which it registers, so the
  // states follow a cycle later. The accumulator holds them until its next block starts.
  logic                   load_valid_q;
  logic [BLOCK_TAG_W-1:0] load_block_q;
  logic                   load_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q  <= 1'b0;
      load_block_q  <= '0;
      load_buffer_q <= 1'b0;
    end else begin
      load_valid_q  <= complete_valid_q;
      load_block_q  <= complete_block_q;
      load_buffer_q <= complete_buffer_q;
    end
  end

  always_comb begin
    col_load_o.valid = load_valid_q;
    col_load_o.block = load_block_q;
    for (int unsigned c = 0; c < BLOCK; c++) begin
      col_load_o.state[c] = {1'b0, column_q[load_buffer_q][c]};
    end
  end

`ifndef SYNTHESIS
  // A lane read and a slot close never meet on one entry, but where the close goes straight
  // to the lane
  for (genvar l = 0; l < SC_LANES; l++) begin : g_lane_checks
    for (genvar k = 0; k < (CLOSE_TO_LANE ? 0 : CLOSES); k++) begin : g_close
      a_no_collision :
      assert property (@(posedge clk) disable iff (!rst_n) lane[l].valid && close[k] |-> lane_of(
          segment[k].slot
      ) != SC_LANE_W'(unsigned'(l)) || depth_of(
          segment[k].slot
      ) != depth_of(
          lane[l].slot
      ));
    end
    a_lane_place :
    assert property (@(posedge clk) disable iff (!rst_n) lane[l].valid |-> lane_of(
        lane[l].slot
    ) == SC_LANE_W'(unsigned'(l)));
  end

  // Rows of one cycle are distinct
  for (genvar i = 0; i < ARRIVAL_ROWS; i++) begin : g_distinct
    for (genvar j = i + 1; j < ARRIVAL_ROWS; j++) begin : g_pair
      a_rows_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          row_syn_o[i].valid && row_syn_o[j].valid |->
          row_syn_o[i].row != row_syn_o[j].row || row_syn_o[i].block != row_syn_o[j].block);
    end
  end

  // One completion per block start. A tag may complete again after a flush or a far-end
  // restart, but only after a new row 0 of its own. Starts are taken at the segment stage,
  // a cycle ahead of the completions, so a start in a completion cycle belongs to a later
  // block.
  localparam int unsigned TAGS = 1 << BLOCK_TAG_W;

  logic [TAGS-1:0] tag_start;
  logic [TAGS-1:0] tag_open_q;

  always_comb begin
    tag_start = '0;
    for (int unsigned k = 0; k < SC_SEGMENTS; k++) begin
      if (seg_valid && segment[k].valid && segment[k].first && (segment[k].row == '0)) begin
        tag_start[segment[k].block[BLOCK_TAG_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open_q <= '0;
    end else begin
      tag_open_q <= (tag_open_q & ~(complete_o.valid ? TAGS'(1) << complete_o.block : '0))
          | tag_start;
    end
  end

  a_one_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_o.valid |-> tag_open_q[complete_o.block]);

  a_load_with_complete :
  assert property (@(posedge clk) disable iff (!rst_n) col_load_o.valid == $past(complete_o.valid));

  // Fixed latency: every output traces back to a counted word LATENCY cycles before
  logic [LATENCY-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[LATENCY-2:0], 1'b1};
    end
  end

  a_complete_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q[LATENCY-1] && complete_o.valid |->
      $past(
      word_i.valid && counts, LATENCY
  ));

  logic any_row;

  always_comb begin
    any_row = 1'b0;
    for (int unsigned l = 0; l < ARRIVAL_ROWS; l++) begin
      any_row = any_row || row_syn_o[l].valid;
    end
  end

  a_rows_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[LATENCY-1] && any_row |-> $past(
      word_i.valid && counts, LATENCY
  ));
`endif

endmodule
