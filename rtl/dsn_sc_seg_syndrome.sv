// Segment syndromes of one frame word for the staircase code. A word holds the
// information bits of up to three row slots and the parity lanes of up to 16 slots,
// and each bit also adds its column-half weight to its column. We look the word's
// layout up by word index, shift the information bits into column order, and leave
// the last register stage to feed the XOR trees, so the outputs are combinational
// from it, three cycles after the input.
module dsn_sc_seg_syndrome
  import dsn_fec_pkg::*;
  import dsn_sc_seg_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type side_t = logic,
    parameter type segment_t = logic,
    parameter type lane_t = logic,
    // Add the parity lanes to the columns of the parity region
    parameter bit LANE_COLUMNS = 1'b1,
    localparam int unsigned WORD_BITS = CFG.word_width,
    localparam int unsigned INDEX_W = $clog2(frame_words(CFG)),
    localparam int unsigned FRAME_W = $clog2(CFG.mf_frames),
    localparam int unsigned SC_SEGMENTS = sc_segments(CFG),
    localparam int unsigned SC_LANES = sc_lanes(CFG),
    localparam int unsigned BLOCK = CFG.block_size,
    localparam int unsigned SC_COLUMN_W = syn_width(CFG) + 1
) (
    input  logic                                                   clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                   valid_i,
    input  logic     [  WORD_BITS-1:0]                             data_i,
    input  logic     [    INDEX_W-1:0]                             word_index_i,
    input  logic     [    FRAME_W-1:0]                             frame_index_i,
    input  side_t                                                  side_i,
    output logic                                                   valid_o,
    output side_t                                                  side_o,
    output segment_t [SC_SEGMENTS-1:0]                             segment_o,
    output lane_t    [   SC_LANES-1:0]                             lane_o,
    output logic     [            1:0]                             block_start_o,
    output logic     [            1:0][BLOCK-1:0][SC_COLUMN_W-1:0] column_o
);

  localparam int unsigned SC_SYN_W = syn_width(CFG);
  localparam int unsigned SC_SLOT_W = sc_slot_w(CFG);
  localparam int unsigned SC_ROW_W = sc_row_w(CFG);
  localparam int unsigned SC_BLOCK_NUM_W = sc_block_num_w(CFG);
  localparam int unsigned LANE_BITS = state_width(CFG);
  localparam int unsigned LANE_OFFSET = sc_lane_offset(CFG);
  localparam int unsigned INFO_COLUMNS = row_info_bits(CFG);
  localparam int unsigned WORDS_PER_FRAME = frame_words(CFG);
  localparam int unsigned FRAME_SLOTS = frame_slots(CFG);
  localparam int unsigned FRAMES = CFG.mf_frames;
  localparam int unsigned SC_SHIFT_BIAS = INFO_COLUMNS - 1;
  localparam int unsigned SC_ROW_MARGIN = sc_row_margin(CFG);
  localparam int unsigned ALIGNED_W = SC_SEGMENTS * INFO_COLUMNS;
  localparam int unsigned SHIFT_W = $clog2(WORD_BITS + SC_SHIFT_BIAS);
  localparam int unsigned PADDED_W = ALIGNED_W + WORD_BITS + SC_SHIFT_BIAS;
  localparam int unsigned U_W = ((SC_ROW_W > SC_SLOT_W) ? SC_ROW_W : SC_SLOT_W) + 2;
  localparam int unsigned LANE_BASE_W = U_W - 1;
  localparam int unsigned WEIGHT_INDEX_W = $clog2(BLOCK + SC_ROW_MARGIN);
  localparam int unsigned FIELD_DEGREE = CFG.field_degree;
  localparam int unsigned POWERS = CFG.t;
  localparam int unsigned STEPS = (SC_LANES > SC_SEGMENTS) ? SC_LANES : SC_SEGMENTS;
  localparam int unsigned LANE_SYN_BITS = SC_SYN_W;
  localparam int unsigned LANE_CHECK_LOW = SC_SYN_W;
  localparam logic [U_W-1:0] BLOCK_ROWS = U_W'(BLOCK);

  typedef logic [SC_SYN_W-1:0] syn_t;
  typedef logic [SC_COLUMN_W-1:0] column_t;

  // Layout of one frame word
  typedef struct packed {
    logic [SC_LANES-1:0]    lane_mask;  // parity lanes
    logic [LANE_BASE_W-1:0] lane_base;  // frame slot of lane 0, two's complement
    logic [SC_SEGMENTS-1:0] seg_valid;  // information segments present
    logic [SC_SEGMENTS-1:0] seg_start;  // segments holding column 0
    logic [SC_SEGMENTS-1:0] seg_end;    // segments holding the last information column
    logic [SC_SLOT_W-1:0]   seg_slot;   // frame slot of segment 0
    logic [SHIFT_W-1:0]     shift;      // word bit of column 0 of segment 0, plus the bias
  } word_layout_t;

  typedef word_layout_t [WORDS_PER_FRAME-1:0] word_table_t;
  typedef logic [FRAMES-1:0][SC_ROW_W-1:0] frame_row_table_t;
  typedef logic [FRAMES-1:0][SC_BLOCK_NUM_W-1:0] frame_block_table_t;
  typedef syn_t [BLOCK-1:0] row_weight_table_t;
  typedef syn_t [2**WEIGHT_INDEX_W-1:0] column_weight_table_t;
  typedef logic [2*POWERS*STEPS-1:0][FIELD_DEGREE*FIELD_DEGREE-1:0] step_table_t;

  // Tables from the layout function and the field. The package's weights and matrices are
  // as wide as the largest field, so a smaller one leaves high bits unread.
  // verilator lint_off UNUSEDSIGNAL
  function automatic word_table_t word_layouts();
    word_table_t layouts;
    for (int unsigned word = 0; word < WORDS_PER_FRAME; word++) begin
      layouts[word] = '0;
    end
    for (int unsigned slot = 0; slot < FRAME_SLOTS; slot++) begin
      int unsigned first;
      int unsigned last;
      int unsigned parity;
      int unsigned lane;
      first = slot_bit_place(CFG, slot, 0);
      last  = slot_bit_place(CFG, slot, INFO_COLUMNS - 1);
      for (int unsigned word = first / WORD_BITS; word <= last / WORD_BITS; word++) begin
        logic [$clog2(SC_SEGMENTS+1)-1:0] k;
        if (layouts[word].seg_valid == '0) begin
          layouts[word].seg_slot = SC_SLOT_W'(slot);
          layouts[word].shift    = SHIFT_W'(first + SC_SHIFT_BIAS - word * WORD_BITS);
        end
        k = $bits(k)'(slot - 32'(layouts[word].seg_slot));
        layouts[word].seg_valid[k] = 1'b1;
        if (first / WORD_BITS == word) begin
          layouts[word].seg_start[k] = 1'b1;
        end
        if (last / WORD_BITS == word) begin
          layouts[word].seg_end[k] = 1'b1;
        end
      end
      parity = slot_bit_place(CFG, slot, INFO_COLUMNS) / WORD_BITS;
      lane = slot_lane(CFG, slot);
      layouts[parity].lane_mask[lane] = 1'b1;
      layouts[parity].lane_base = LANE_BASE_W'(slot - lane);
    end
    return layouts;
  endfunction

  function automatic frame_row_table_t frame_rows();
    frame_row_table_t rows;
    for (int unsigned frame = 0; frame < FRAMES; frame++) begin
      rows[frame] = SC_ROW_W'(FRAME_SLOTS * frame % BLOCK);
    end
    return rows;
  endfunction

  function automatic frame_block_table_t frame_blocks();
    frame_block_table_t blocks;
    for (int unsigned frame = 0; frame < FRAMES; frame++) begin
      blocks[frame] = SC_BLOCK_NUM_W'(FRAME_SLOTS * frame / BLOCK);
    end
    return blocks;
  endfunction

  function automatic row_weight_table_t row_weights();
    row_weight_table_t weights;
    for (int unsigned i = 0; i < BLOCK; i++) begin
      logic [29:0] weight;
      weight     = sc_row_weight(CFG, i);
      weights[i] = weight[SC_SYN_W-1:0];
    end
    return weights;
  endfunction

  function automatic column_weight_table_t column_weights();
    column_weight_table_t weights;
    for (int unsigned entry = 0; entry < 2 ** WEIGHT_INDEX_W; entry++) begin
      logic [29:0] weight;
      weight         = sc_column_weight(CFG, entry);
      weights[entry] = weight[SC_SYN_W-1:0];
    end
    return weights;
  endfunction

  function automatic step_table_t steps();
    step_table_t matrices;
    for (int unsigned step = 0; step < STEPS; step++) begin
      for (int unsigned wrap = 0; wrap < 2; wrap++) begin
        for (int unsigned j = 0; j < POWERS; j++) begin
          logic [99:0] matrix;
          matrix = sc_step(CFG, step, wrap, 2 * j + 1);
          matrices[2*POWERS*step+POWERS*wrap+j] = matrix[FIELD_DEGREE*FIELD_DEGREE-1:0];
        end
      end
    end
    return matrices;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  localparam word_table_t SC_WORD_LAYOUT = word_layouts();
  localparam frame_row_table_t SC_FRAME_ROW = frame_rows();
  localparam frame_block_table_t SC_FRAME_BLOCK = frame_blocks();
  localparam row_weight_table_t SC_ROW_WEIGHT = row_weights();
  localparam column_weight_table_t SC_COLUMN_WEIGHT = column_weights();
  localparam step_table_t SC_STEP = steps();

  // Constant multipliers in the field, the syndromes side by side
  function automatic syn_t step_weight(syn_t weight, int unsigned step, bit wrap);
    syn_t result;
    result = '0;
    for (int unsigned j = 0; j < POWERS; j++) begin
      logic [FIELD_DEGREE*FIELD_DEGREE-1:0] matrix;
      matrix = SC_STEP[2*POWERS*step+POWERS*32'(wrap)+j];
      for (int unsigned b = 0; b < FIELD_DEGREE; b++) begin
        if (weight[FIELD_DEGREE*j+b]) begin
          result[FIELD_DEGREE*j+:FIELD_DEGREE] ^= matrix[FIELD_DEGREE*b+:FIELD_DEGREE];
        end
      end
    end
    return result;
  endfunction

  // Stage 1: input
  logic                  valid_q1;
  side_t                 side_q1;
  logic  [WORD_BITS-1:0] data_q1;
  logic  [  INDEX_W-1:0] word_index_q1;
  logic  [  FRAME_W-1:0] frame_index_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      side_q1  <= '0;
    end else begin
      valid_q1 <= valid_i;
      side_q1  <= side_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      data_q1        <= data_i;
      word_index_q1  <= word_index_i;
      frame_index_q1 <= frame_index_i;
    end
  end

  // Word and frame layout
  logic [      SC_LANES-1:0] lane_mask;
  logic [   LANE_BASE_W-1:0] lane_base;
  logic [   SC_SEGMENTS-1:0] seg_valid;
  logic [   SC_SEGMENTS-1:0] seg_first;
  logic [   SC_SEGMENTS-1:0] seg_last;
  logic [     SC_SLOT_W-1:0] seg_slot;
  logic [       SHIFT_W-1:0] shift;
  logic [      SC_ROW_W-1:0] frame_row;
  logic [SC_BLOCK_NUM_W-1:0] frame_block;
  logic [     WORD_BITS-1:0] info_bits;
  logic [           U_W-1:0] seg_base;
  logic [           U_W-1:0] seg_base_row;
  logic [SC_BLOCK_NUM_W-1:0] seg_base_block;
  logic [           U_W-1:0] lane_base_u;
  logic [           U_W-1:0] lane_base_row;
  logic [SC_BLOCK_NUM_W-1:0] lane_base_block;

  always_comb begin
    lane_mask   = '0;
    lane_base   = '0;
    seg_valid   = '0;
    seg_first   = '0;
    seg_last    = '0;
    seg_slot    = '0;
    shift       = '0;
    frame_row   = '0;
    frame_block = '0;
    if (32'(word_index_q1) < WORDS_PER_FRAME) begin
      lane_mask = SC_WORD_LAYOUT[word_index_q1].lane_mask;
      lane_base = SC_WORD_LAYOUT[word_index_q1].lane_base;
      seg_valid = SC_WORD_LAYOUT[word_index_q1].seg_valid;
      seg_first = SC_WORD_LAYOUT[word_index_q1].seg_start;
      seg_last  = SC_WORD_LAYOUT[word_index_q1].seg_end;
      seg_slot  = SC_WORD_LAYOUT[word_index_q1].seg_slot;
      shift     = SC_WORD_LAYOUT[word_index_q1].shift;
    end
    if (32'(frame_index_q1) < FRAMES) begin
      frame_row   = SC_FRAME_ROW[frame_index_q1];
      frame_block = SC_FRAME_BLOCK[frame_index_q1];
    end

    // Block rows of segment 0 and lane 0. The lane base can sit up to 15 rows before
    // the block when lane 0 is not parity.
    seg_base = U_W'(frame_row) + U_W'(seg_slot);
    if (seg_base >= BLOCK_ROWS) begin
      seg_base_row   = seg_base - BLOCK_ROWS;
      seg_base_block = frame_block + 1'b1;
    end else begin
      seg_base_row   = seg_base;
      seg_base_block = frame_block;
    end

    lane_base_u = U_W'(frame_row) + {lane_base[LANE_BASE_W-1], lane_base};
    if ($signed(lane_base_u) >= $signed(BLOCK_ROWS)) begin
      lane_base_row   = lane_base_u - BLOCK_ROWS;
      lane_base_block = frame_block + 1'b1;
    end else begin
      lane_base_row   = lane_base_u;
      lane_base_block = frame_block;
    end

    info_bits = data_q1;
    for (int unsigned lane = 0; lane < SC_LANES; lane++) begin
      if (lane_mask[lane]) begin
        info_bits[LANE_OFFSET+LANE_BITS*lane+:LANE_BITS] = '0;
      end
    end
  end

  // Stage 2: layout
  logic                       valid_q2;
  side_t                      side_q2;
  logic  [     WORD_BITS-1:0] info_q2;
  logic  [     WORD_BITS-1:0] data_q2;
  logic  [      SC_LANES-1:0] lane_mask_q2;
  logic  [     SC_SLOT_W-1:0] lane_base_q2;
  logic  [   SC_SEGMENTS-1:0] seg_valid_q2;
  logic  [   SC_SEGMENTS-1:0] seg_first_q2;
  logic  [   SC_SEGMENTS-1:0] seg_last_q2;
  logic  [     SC_SLOT_W-1:0] seg_slot_q2;
  logic  [       SHIFT_W-1:0] shift_q2;
  logic  [           U_W-1:0] seg_base_row_q2;
  logic  [SC_BLOCK_NUM_W-1:0] seg_base_block_q2;
  logic  [           U_W-1:0] lane_base_row_q2;
  logic  [SC_BLOCK_NUM_W-1:0] lane_base_block_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      side_q2  <= '0;
    end else begin
      valid_q2 <= valid_q1;
      side_q2  <= side_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      info_q2            <= info_bits;
      data_q2            <= data_q1;
      lane_mask_q2       <= lane_mask;
      lane_base_q2       <= SC_SLOT_W'(lane_base);
      seg_valid_q2       <= seg_valid;
      seg_first_q2       <= seg_first;
      seg_last_q2        <= seg_last;
      seg_slot_q2        <= seg_slot;
      shift_q2           <= shift;
      seg_base_row_q2    <= seg_base_row;
      seg_base_block_q2  <= seg_base_block;
      lane_base_row_q2   <= lane_base_row;
      lane_base_block_q2 <= lane_base_block;
    end
  end

  // Column order of the information bits
  logic [ PADDED_W-1:0] padded;
  logic [ALIGNED_W-1:0] aligned;

  assign padded  = {{ALIGNED_W{1'b0}}, info_q2, {SC_SHIFT_BIAS{1'b0}}};
  assign aligned = ALIGNED_W'(padded >> shift_q2);

  // Rows, blocks and column weights
  syn_t                       seg_base_weight;
  syn_t                       lane_base_weight;
  segment_t [SC_SEGMENTS-1:0] seg_layout;
  lane_t    [   SC_LANES-1:0] lane_layout;

  always_comb begin
    seg_base_weight  = SC_COLUMN_WEIGHT[WEIGHT_INDEX_W'(seg_base_row_q2+U_W'(SC_ROW_MARGIN))];
    lane_base_weight = SC_COLUMN_WEIGHT[WEIGHT_INDEX_W'(lane_base_row_q2+U_W'(SC_ROW_MARGIN))];

    for (int unsigned k = 0; k < SC_SEGMENTS; k++) begin
      logic [U_W-1:0] row;
      logic           wrap;
      row = seg_base_row_q2 + U_W'(k);
      wrap = row >= BLOCK_ROWS;
      seg_layout[k] = '0;
      seg_layout[k].valid = valid_q2 && seg_valid_q2[k];
      seg_layout[k].first = seg_first_q2[k];
      seg_layout[k].last = seg_last_q2[k];
      seg_layout[k].slot = seg_slot_q2 + SC_SLOT_W'(k);
      seg_layout[k].row = SC_ROW_W'(wrap ? row - BLOCK_ROWS : row);
      seg_layout[k].block = seg_base_block_q2 + SC_BLOCK_NUM_W'(wrap);
      seg_layout[k].weight = wrap ? step_weight(seg_base_weight, k, 1'b1) :
          step_weight(seg_base_weight, k, 1'b0);
    end

    for (int unsigned lane = 0; lane < SC_LANES; lane++) begin
      logic [U_W-1:0] row;
      logic           wrap;
      row = lane_base_row_q2 + U_W'(lane);
      wrap = $signed(row) >= $signed(BLOCK_ROWS);
      lane_layout[lane] = '0;
      lane_layout[lane].valid = valid_q2 && lane_mask_q2[lane];
      lane_layout[lane].slot = lane_base_q2 + SC_SLOT_W'(lane);
      lane_layout[lane].row = SC_ROW_W'(wrap ? row - BLOCK_ROWS : row);
      lane_layout[lane].block = lane_base_block_q2 + SC_BLOCK_NUM_W'(wrap);
      lane_layout[lane].weight = wrap ? step_weight(lane_base_weight, lane, 1'b1) :
          step_weight(lane_base_weight, lane, 1'b0);
    end
  end

  // Stage 3: bits in column order
  logic                       valid_q3;
  side_t                      side_q3;
  logic     [  ALIGNED_W-1:0] aligned_q3;
  logic     [  WORD_BITS-1:0] lanes_q3;
  segment_t [SC_SEGMENTS-1:0] seg_q3;
  lane_t    [   SC_LANES-1:0] lane_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
      side_q3  <= '0;
      seg_q3   <= '0;
      lane_q3  <= '0;
    end else begin
      valid_q3 <= valid_q2;
      side_q3  <= side_q2;
      seg_q3   <= seg_layout;
      lane_q3  <= lane_layout;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      aligned_q3 <= aligned;
      lanes_q3   <= data_q2;
    end
  end

  // Row-half syndromes
  always_comb begin
    for (int unsigned k = 0; k < SC_SEGMENTS; k++) begin
      segment_o[k]        = seg_q3[k];
      segment_o[k].syn    = '0;
      segment_o[k].parity = 1'b0;
      for (int unsigned i = 0; i < INFO_COLUMNS; i++) begin
        if (aligned_q3[INFO_COLUMNS*k+i]) begin
          segment_o[k].syn    = segment_o[k].syn ^ SC_ROW_WEIGHT[i];
          segment_o[k].parity = ~segment_o[k].parity;
        end
      end
    end
    for (int unsigned lane = 0; lane < SC_LANES; lane++) begin
      logic [LANE_BITS-1:0] bits;
      bits                = lanes_q3[LANE_OFFSET+LANE_BITS*lane+:LANE_BITS];
      lane_o[lane]        = lane_q3[lane];
      lane_o[lane].check  = bits[LANE_CHECK_LOW+:2];
      lane_o[lane].parity = ^bits[LANE_SYN_BITS-1:0];
      lane_o[lane].syn    = '0;
      for (int unsigned t = 0; t < LANE_SYN_BITS; t++) begin
        if (bits[t]) begin
          lane_o[lane].syn = lane_o[lane].syn ^ SC_ROW_WEIGHT[INFO_COLUMNS+t];
        end
      end
    end
  end

  // Column-half contributions, split by block number parity
  always_comb begin
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned c = 0; c < BLOCK; c++) begin
        column_o[g][c] = '0;
      end
      for (int unsigned c = 0; c < INFO_COLUMNS; c++) begin
        for (int unsigned k = 0; k < SC_SEGMENTS; k++) begin
          if (seg_q3[k].valid && (seg_q3[k].block[0] == 1'(g)) && aligned_q3[INFO_COLUMNS*k+c])
          begin
            column_o[g][c] = column_o[g][c] ^ {1'b1, seg_q3[k].weight};
          end
        end
      end
      if (LANE_COLUMNS) begin
        for (int unsigned t = 0; t < LANE_BITS; t++) begin
          for (int unsigned lane = 0; lane < SC_LANES; lane++) begin
            if (lane_q3[lane].valid && (lane_q3[lane].block[0] == 1'(g))
                && lanes_q3[LANE_OFFSET+LANE_BITS*lane+t]) begin
              column_o[g][INFO_COLUMNS+t] = column_o[g][INFO_COLUMNS+t]
                  ^ {1'b1, lane_q3[lane].weight};
            end
          end
        end
      end
    end
  end

  // Row 0 of a block starts here
  always_comb begin
    block_start_o = '0;
    for (int unsigned k = 0; k < SC_SEGMENTS; k++) begin
      if (seg_q3[k].valid && seg_q3[k].first && (seg_q3[k].row == '0)) begin
        block_start_o[seg_q3[k].block[0]] = 1'b1;
      end
    end
  end

  assign valid_o = valid_q3;
  assign side_o  = side_q3;

`ifndef SYNTHESIS
  // Segments follow each other and only the last one can stop short
  if (SC_SEGMENTS > 1) begin : g_second_segment
    property p_segments_in_order;
      @(posedge clk) disable iff (!rst_n)
      valid_q3 && seg_q3[1].valid |-> seg_q3[0].valid && seg_q3[0].last && seg_q3[1].first;
    endproperty
    a_segments_in_order :
    assert property (p_segments_in_order);
  end

  if (SC_SEGMENTS > 2) begin : g_third_segment
    property p_third_segment;
      @(posedge clk) disable iff (!rst_n)
      valid_q3 && seg_q3[2].valid |-> seg_q3[1].last && !seg_q3[2].last;
    endproperty
    a_third_segment :
    assert property (p_third_segment);
  end

  // A block starts at most once in a word
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(&block_start_o));

  // Lanes of one word never wrap twice
  property p_lane_rows;
    @(posedge clk) disable iff (!rst_n)
    valid_q3 |-> 32'(lane_q3[0].row) < BLOCK || !lane_q3[0].valid;
  endproperty
  a_lane_rows :
  assert property (p_lane_rows);

  // Fixed latency of three cycles once the pipeline holds only words from after reset
  logic [2:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[1:0], 1'b1};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[2] |-> valid_o == $past(
      valid_i, 3
  ));
`endif

endmodule
