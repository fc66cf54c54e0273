// Staircase encoder on the transmit frame stream. Every staircase row takes its 32
// parity bits from the syndrome of its information bits and the column state of the
// previous block, which we build in flops while that block streams, parity columns
// included. Parities wait in a small buffer until the parity lanes of their frame row
// pass the output stage. Words of other modes pass through unchanged.
module dsn_sc_encoder
  import dsn_fec_pkg::*;
  import dsn_sc_seg_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type tx_word_t = dsn_fec_pkg::tx_word_t
) (
    input  logic     clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tx_word_t in_i,
    output tx_word_t out_o
);

  // A row's parity is in the buffer five cycles after the word that closes the row, and
  // its lane leaves three cycles after its own word. Where the parity comes less than two
  // words after the close (one word at the formal size), the lanes wait for it.
  localparam int unsigned PARITY_WAIT = (sc_parity_distance(
      CFG
  ) < 2) ? 2 - sc_parity_distance(
      CFG
  ) : 0;
  // Cycles from in_i to out_o
  localparam int unsigned LATENCY = 4 + PARITY_WAIT;
  localparam int unsigned DELAY = LATENCY - 1;
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned SC_SEGMENTS = sc_segments(CFG);
  localparam int unsigned SC_LANES = sc_lanes(CFG);
  localparam int unsigned SC_LANE_DEPTH = sc_lane_depth(CFG);
  localparam int unsigned SC_LANE_W = sc_width(SC_LANES);
  localparam int unsigned SC_LANE_DEPTH_W = sc_width(SC_LANE_DEPTH);
  localparam int unsigned SC_SLOT_W = sc_slot_w(CFG);
  localparam int unsigned SC_ROW_W = sc_row_w(CFG);
  localparam int unsigned SC_BLOCK_NUM_W = sc_block_num_w(CFG);
  localparam int unsigned SC_SYN_W = syn_width(CFG);
  localparam int unsigned LANE_BITS = state_width(CFG);
  localparam int unsigned LANE_OFFSET = sc_lane_offset(CFG);
  // Only the first two segments of a word can hold the last information column
  localparam int unsigned CLOSES = (SC_SEGMENTS < 2) ? SC_SEGMENTS : 2;
  localparam int unsigned INFO_COLUMNS = row_info_bits(CFG);
  localparam int unsigned CHECK_COLUMN = SC_SYN_W;
  localparam int unsigned GROUP_COLUMNS_W = (SC_ROW_W > 5) ? 5 : SC_ROW_W - 1;
  localparam int unsigned COLUMN_GROUP_W = SC_ROW_W - GROUP_COLUMNS_W;
  localparam int unsigned COLUMN_GROUPS = 2 ** COLUMN_GROUP_W;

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
    logic [1:0]                check;
    logic                      parity;
    syn_t                      syn;
    syn_t                      weight;
  } lane_t;

  // BCH parity bits for each syndrome bit. The package's map is as wide as the largest
  // field, so a smaller one leaves high bits unread.
  typedef syn_t [SC_SYN_W-1:0] parity_map_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic parity_map_t parity_maps();
    parity_map_t maps;
    for (int unsigned b = 0; b < SC_SYN_W; b++) begin
      logic [29:0] map;
      map     = sc_parity_map(CFG, b);
      maps[b] = map[SC_SYN_W-1:0];
    end
    return maps;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam parity_map_t SC_PARITY_MAP = parity_maps();

  function automatic logic [SC_LANE_W-1:0] lane_of(logic [SC_SLOT_W-1:0] slot);
    return SC_LANE_W'(slot_lane(CFG, 32'(slot)));
  endfunction

  function automatic logic [SC_LANE_DEPTH_W-1:0] depth_of(logic [SC_SLOT_W-1:0] slot);
    return SC_LANE_DEPTH_W'(slot_depth(CFG, 32'(slot)));
  endfunction

  typedef struct packed {
    logic                      valid;
    logic [SC_SLOT_W-1:0]      slot;
    logic                      buffer;
    syn_t                      weight;
    syn_t                      syn;
    logic                      info_parity;
    logic                      column_zero;
    logic [COLUMN_GROUP_W-1:0] column_group;
  } target_t;

  typedef struct packed {
    logic                 valid;
    logic                 buffer;
    syn_t                 weight;
    logic [LANE_BITS-1:0] bits;
  } row_parity_t;

  typedef struct packed {
    logic                 valid;
    logic [SC_SLOT_W-1:0] slot;
    logic                 parity;
    syn_t                 syn;
  } carry_t;

  // Word delay line
  logic     [DELAY-1:0] valid_q;
  tx_word_t [DELAY-1:0] word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], in_i.valid};
    end
  end

  always_ff @(posedge clk) begin
    word_q[0] <= in_i;
    for (int unsigned i = 1; i < DELAY; i++) begin
      word_q[i] <= word_q[i-1];
    end
  end

  // Segment syndromes
  logic                                  seg_valid;
  logic                                  seg_chain;
  segment_t [SC_SEGMENTS-1:0]            segment;
  lane_t    [   SC_LANES-1:0]            lane;
  logic     [            1:0]            block_start;
  column_t  [            1:0][BLOCK-1:0] seg_column;

  dsn_sc_seg_syndrome #(
      .CFG(CFG),
      .side_t(logic),
      .segment_t(segment_t),
      .lane_t(lane_t),
      .LANE_COLUMNS(1'b0)
  ) u_seg_syndrome (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(in_i.valid && (in_i.mode == MODE_STAIRCASE)),
      .data_i(in_i.data),
      .word_index_i(in_i.word_index),
      .frame_index_i(in_i.frame_index),
      .side_i(in_i.chain_start && (in_i.word_index == '0)),
      .valid_o(seg_valid),
      .side_o(seg_chain),
      .segment_o(segment),
      .lane_o(lane),
      .block_start_o(block_start),
      .column_o(seg_column)
  );

  // Column state of the block being built and of the one before
  column_t [1:0][BLOCK-1:0] column_q;
  logic    [1:0]            column_zero_q;
  logic    [1:0]            column_zero;
  logic                     chain_now;
  logic                     chain_previous;

  // A chain start reads the block before it as zeros from its first word on
  assign chain_now      = seg_valid && seg_chain;
  assign chain_previous = ~segment[0].block[0];
  assign column_zero[0] = column_zero_q[0] || (chain_now && !chain_previous);
  assign column_zero[1] = column_zero_q[1] || (chain_now && chain_previous);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_zero_q <= '1;
    end else begin
      for (int unsigned g = 0; g < 2; g++) begin
        if (block_start[g]) begin
          column_zero_q[g] <= 1'b0;
        end else if (chain_now && (chain_previous == 1'(g))) begin
          column_zero_q[g] <= 1'b1;
        end
      end
    end
  end

  // Information syndrome of a slot that started in the previous word
  carry_t carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (seg_valid) begin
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

  // Target syndromes of the rows that close in this word. The column entry is read in
  // two steps: one entry of every group of 32 columns before the register and the group
  // after it, because a single 510-way read left almost no margin in the layout
  // estimate. The first step must stay in this cycle, since a block start clears the
  // column state in the next.
  target_t [CLOSES-1:0]                    target;
  target_t [CLOSES-1:0]                    target_q;
  column_t [CLOSES-1:0][COLUMN_GROUPS-1:0] entry;
  column_t [CLOSES-1:0][COLUMN_GROUPS-1:0] entry_q;

  always_comb begin
    for (int unsigned k = 0; k < CLOSES; k++) begin
      logic previous;
      syn_t info_syn;
      logic info_parity;
      previous = ~segment[k].block[0];
      for (int unsigned g = 0; g < COLUMN_GROUPS; g++) begin
        logic [SC_ROW_W-1:0] column_index;
        column_index = {COLUMN_GROUP_W'(g), segment[k].row[GROUP_COLUMNS_W-1:0]};
        entry[k][g]  = (32'(column_index) < BLOCK) ? column_q[previous][column_index] : '0;
      end
      info_syn    = segment[k].syn;
      info_parity = segment[k].parity;
      if (!segment[k].first) begin
        info_syn    = info_syn ^ carry_q.syn;
        info_parity = info_parity ^ carry_q.parity;
      end
      target[k].valid        = seg_valid && segment[k].valid && segment[k].last;
      target[k].slot         = segment[k].slot;
      target[k].buffer       = segment[k].block[0];
      target[k].weight       = segment[k].weight;
      target[k].syn          = info_syn;
      target[k].info_parity  = info_parity;
      target[k].column_zero  = column_zero[previous];
      target[k].column_group = segment[k].row[SC_ROW_W-1-:COLUMN_GROUP_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
    end else begin
      target_q <= target;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= entry;
  end

  // Parity bits from the target syndromes
  row_parity_t [CLOSES-1:0] row_parity;
  row_parity_t [CLOSES-1:0] row_parity_q;

  always_comb begin
    for (int unsigned k = 0; k < CLOSES; k++) begin
      column_t column;
      syn_t    syn;
      syn_t    bch;
      column = target_q[k].column_zero ? '0 : entry_q[k][target_q[k].column_group];
      syn    = target_q[k].syn ^ column[SC_SYN_W-1:0];
      bch    = '0;
      for (int unsigned b = 0; b < SC_SYN_W; b++) begin
        if (syn[b]) begin
          bch = bch ^ SC_PARITY_MAP[b];
        end
      end
      row_parity[k].valid  = target_q[k].valid;
      row_parity[k].buffer = target_q[k].buffer;
      row_parity[k].weight = target_q[k].weight;
      row_parity[k].bits   = {target_q[k].info_parity ^ (^bch), column[CHECK_COLUMN], bch};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_parity_q <= '0;
    end else begin
      row_parity_q <= row_parity;
    end
  end

  // Parity buffer, placed by lane so that each lane reads one of four entries
  logic [SC_LANES-1:0][SC_LANE_DEPTH-1:0][LANE_BITS-1:0] parity_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < CLOSES; k++) begin
      if (target_q[k].valid) begin
        parity_q[lane_of(target_q[k].slot)][depth_of(target_q[k].slot)] <= row_parity[k].bits;
      end
    end
  end

  // Column update: information columns from the word, parity columns from the rows
  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned c = 0; c < INFO_COLUMNS; c++) begin
        column_q[g][c] <= (block_start[g] ? '0 : column_q[g][c]) ^ seg_column[g][c];
      end
      for (int unsigned t = 0; t < LANE_BITS; t++) begin
        column_t update;
        update = '0;
        for (int unsigned k = 0; k < CLOSES; k++) begin
          if (row_parity_q[k].valid && (row_parity_q[k].buffer == 1'(g)) && row_parity_q[k].bits[t])
          begin
            update = update ^ {1'b1, row_parity_q[k].weight};
          end
        end
        column_q[g][INFO_COLUMNS+t] <= (block_start[g] ? '0 : column_q[g][INFO_COLUMNS+t]) ^ update;
      end
    end
  end

  // Lanes in step with the output
  lane_t [SC_LANES-1:0] lane_out;

  if (PARITY_WAIT > 0) begin : g_lane_wait
    lane_t [PARITY_WAIT-1:0][SC_LANES-1:0] lane_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_q <= '0;
      end else begin
        lane_q[0] <= lane;
        for (int unsigned i = 1; i < PARITY_WAIT; i++) begin
          lane_q[i] <= lane_q[i-1];
        end
      end
    end

    assign lane_out = lane_q[PARITY_WAIT-1];
  end else begin : g_lane_now
    assign lane_out = lane;
  end

  // Output with the parity lanes filled in
  tx_word_t out_next;

  always_comb begin
    out_next       = word_q[DELAY-1];
    out_next.valid = valid_q[DELAY-1];
    for (int unsigned l = 0; l < SC_LANES; l++) begin
      if (lane_out[l].valid) begin
        out_next.data[LANE_OFFSET+LANE_BITS*l+:LANE_BITS] = parity_q[l][depth_of(lane_out[l].slot)];
      end
    end
  end

  logic     out_valid_q;
  tx_word_t out_fields_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_next.valid;
    end
  end


  always_ff @(posedge clk) begin
    out_fields_q <= out_next;
  end

  always_comb begin
    out_o       = out_fields_q;
    out_o.valid = out_valid_q;
  end

`ifndef SYNTHESIS
  // The slot closing in segment 0 is the one carried from the previous word
  property p_carry_matches;
    @(posedge clk) disable iff (!rst_n)
    seg_valid && segment[0].valid && !segment[0].first |->
        carry_q.valid && (carry_q.slot == segment[0].slot);
  endproperty
  a_carry_matches :
  assert property (p_carry_matches);

  // Every parity lane is written before it is read
  logic [SC_LANES-1:0][SC_LANE_DEPTH-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int unsigned l = 0; l < SC_LANES; l++) begin
        if (lane_out[l].valid) begin
          written_q[l][depth_of(lane_out[l].slot)] <= 1'b0;
        end
      end
      for (int unsigned k = 0; k < CLOSES; k++) begin
        if (target_q[k].valid) begin
          written_q[lane_of(target_q[k].slot)][depth_of(target_q[k].slot)] <= 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < SC_LANES; l++) begin : g_lane_checks
    a_lane_place :
    assert property (@(posedge clk) disable iff (!rst_n) lane[l].valid |-> lane_of(
        lane[l].slot
    ) == SC_LANE_W'(unsigned'(l)));
    a_lane_written :
    assert property (@(posedge clk) disable iff (!rst_n) lane_out[l].valid |-> written_q[l][depth_of(
        lane_out[l].slot
    )]);
  end

  // Two rows closing in one word are different slots
  if (CLOSES > 1) begin : g_two_closes
    a_two_closes :
    assert property (@(posedge clk) disable iff (!rst_n)
        target_q[0].valid && target_q[1].valid |-> target_q[0].slot != target_q[1].slot);
  end

  // Fixed latency, once the pipeline holds only words from after reset
  logic [LATENCY-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[LATENCY-2:0], 1'b1};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q[LATENCY-1] |-> out_o.valid == $past(
      in_i.valid, LATENCY
  ));
`endif

endmodule
