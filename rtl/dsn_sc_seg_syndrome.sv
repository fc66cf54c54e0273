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
    // Add the parity lanes to the columns 478 to 509
    parameter bit LANE_COLUMNS = 1'b1
) (
    input  logic                                         clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                         valid_i,
    input  logic     [       WORD_W-1:0]                 data_i,
    input  logic     [ WORD_INDEX_W-1:0]                 word_index_i,
    input  logic     [FRAME_INDEX_W-1:0]                 frame_index_i,
    input  side_t                                        side_i,
    output logic                                         valid_o,
    output side_t                                        side_o,
    output segment_t [  SC_SEGMENTS-1:0]                 segment_o,
    output lane_t    [     SC_LANES-1:0]                 lane_o,
    output logic     [              1:0]                 block_start_o,
    output column_t  [              1:0][BLOCK_SIZE-1:0] column_o
);

  import dsn_sc_tables_pkg::*;

  localparam int unsigned INFO_COLUMNS = SLOT_INFO_BITS;
  localparam int unsigned ALIGNED_W = SC_SEGMENTS * INFO_COLUMNS;
  localparam int unsigned SHIFT_W = 10;
  localparam int unsigned PADDED_W = ALIGNED_W + WORD_W + SC_SHIFT_BIAS;
  localparam int unsigned LANE_BASE_W = 10;
  localparam int unsigned U_W = 11;
  localparam int unsigned WEIGHT_INDEX_W = 10;
  localparam int unsigned FIELD_DEGREE = 10;
  localparam int unsigned LANE_SYN_BITS = SC_SYN_W;
  localparam int unsigned LANE_CHECK_LOW = SC_SYN_W;
  localparam logic [U_W-1:0] BLOCK_ROWS = U_W'(BLOCK_SIZE);

  if (CFG.block_size != BLOCK_SIZE || CFG.field_degree != FIELD_DEGREE) begin : g_cfg_check
    $error("dsn_sc_seg_syndrome is built for 510 x 510 blocks over GF(2^10)");
  end

  // Constant GF(2^10) multipliers, three syndromes side by side
  function automatic syn_t step_weight(syn_t weight, int unsigned step, bit wrap);
    syn_t result;
    result = '0;
    for (int unsigned j = 0; j < 3; j++) begin
      logic [FIELD_DEGREE*FIELD_DEGREE-1:0] matrix;
      matrix = SC_STEP[6*step+3*32'(wrap)+j];
      for (int unsigned b = 0; b < FIELD_DEGREE; b++) begin
        if (weight[FIELD_DEGREE*j+b]) begin
          result[FIELD_DEGREE*j+:FIELD_DEGREE] ^= matrix[FIELD_DEGREE*b+:FIELD_DEGREE];
        end
      end
    end
    return result;
  endfunction

  // Stage 1: input
  logic                      valid_q1;
  side_t                     side_q1;
  logic  [       WORD_W-1:0] data_q1;
  logic  [ WORD_INDEX_W-1:0] word_index_q1;
  logic  [FRAME_INDEX_W-1:0] frame_index_q1;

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
  logic [        WORD_W-1:0] info_bits;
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
    if (32'(word_index_q1) < FRAME_WORDS) begin
      lane_mask = SC_WORD_LANE_MASK[word_index_q1];
      lane_base = SC_WORD_LANE_BASE[word_index_q1];
      seg_valid = SC_WORD_SEG_VALID[word_index_q1];
      seg_first = SC_WORD_SEG_START[word_index_q1];
      seg_last  = SC_WORD_SEG_END[word_index_q1];
      seg_slot  = SC_WORD_SEG_SLOT[word_index_q1];
      shift     = SC_WORD_SHIFT[word_index_q1];
    end
    if (32'(frame_index_q1) < MF_FRAMES) begin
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

    for (int unsigned lane = 0; lane < SC_LANES; lane++) begin
      info_bits[SLOT_PARITY_BITS*lane+:SLOT_PARITY_BITS] =
          lane_mask[lane] ? '0 : data_q1[SLOT_PARITY_BITS*lane+:SLOT_PARITY_BITS];
    end
  end

  // Stage 2: layout
  logic                       valid_q2;
  side_t                      side_q2;
  logic  [        WORD_W-1:0] info_q2;
  logic  [        WORD_W-1:0] data_q2;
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
  logic     [     WORD_W-1:0] lanes_q3;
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
      logic [SLOT_PARITY_BITS-1:0] bits;
      bits                = lanes_q3[SLOT_PARITY_BITS*lane+:SLOT_PARITY_BITS];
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
      for (int unsigned c = 0; c < BLOCK_SIZE; c++) begin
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
        for (int unsigned t = 0; t < SLOT_PARITY_BITS; t++) begin
          for (int unsigned lane = 0; lane < SC_LANES; lane++) begin
            if (lane_q3[lane].valid && (lane_q3[lane].block[0] == 1'(g))
                && lanes_q3[SLOT_PARITY_BITS*lane+t]) begin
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
  property p_segments_in_order;
    @(posedge clk) disable iff (!rst_n)
    valid_q3 && seg_q3[1].valid |-> seg_q3[0].valid && seg_q3[0].last && seg_q3[1].first;
  endproperty
  a_segments_in_order :
  assert property (p_segments_in_order);

  property p_third_segment;
    @(posedge clk) disable iff (!rst_n)
    valid_q3 && seg_q3[2].valid |-> seg_q3[1].last && !seg_q3[2].last;
  endproperty
  a_third_segment :
  assert property (p_third_segment);

  // A block starts at most once in a word
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(&block_start_o));

  // Lanes of one word never wrap twice
  property p_lane_rows;
    @(posedge clk) disable iff (!rst_n)
    valid_q3 |-> lane_q3[0].row < SC_ROW_W'(BLOCK_SIZE) || !lane_q3[0].valid;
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
