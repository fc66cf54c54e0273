// RS(255,239) encoder for the 16 byte-interleaved codewords of each frame row.
// Each codeword has its own LFSR that takes four symbols a cycle. The four symbols are
// regrouped so that a row's 239 information symbols end on a group boundary, with one
// leading zero, so every group is a full four-step update. The row's parity is latched after
// its last group and written into the parity bytes as the words leave the delay line.
module dsn_rs_encoder #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG
) (
    input  logic                                 clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                 in_valid_i,
    input  logic [      dsn_fec_pkg::WORD_W-1:0] in_data_i,
    input  logic [dsn_fec_pkg::WORD_INDEX_W-1:0] in_word_index_i,
    output logic                                 out_valid_o,
    output logic [      dsn_fec_pkg::WORD_W-1:0] out_data_o,
    output logic [dsn_fec_pkg::WORD_INDEX_W-1:0] out_word_index_o
);

  import dsn_fec_pkg::*;
  import dsn_rs_pkg::*;
  import dsn_rs_tables_pkg::*;

  localparam int unsigned LATENCY = 4;
  localparam int unsigned GROUPS_PER_ROW = (RS_K + 1) / SYMBOLS_PER_WORD;
  localparam int unsigned GROUP_INDEX_W = 6;
  localparam int unsigned PARITY_INDEX_W = 4;
  localparam int unsigned SYMBOL_POS_W = 10;

  typedef struct packed {
    logic                 update;
    logic                 first;
    logic                 last;
    logic [QUARTER_W-1:0] carried;
  } group_ctl_t;

  typedef struct packed {
    logic [SYMBOLS_PER_WORD-1:0]                     valid;
    logic [SYMBOLS_PER_WORD-1:0][PARITY_INDEX_W-1:0] index;
  } parity_sel_t;

  typedef struct packed {
    logic [WORD_W-1:0]       data;
    logic [WORD_INDEX_W-1:0] word_index;
    parity_sel_t             parity;
  } stage_t;

  typedef logic [RS_PARITY-1:0][SYMBOL_W-1:0] remainder_t;

  // Group g of a row ends with row symbol 4g + 2, so it completes in the word holding that
  // symbol and takes the symbols before it in that word from the previous word.
  function automatic group_ctl_t decode_group(logic [WORD_INDEX_W-1:0] word_index);
    group_ctl_t ctl;
    logic [GROUP_INDEX_W-1:0] group_index;
    ctl = '0;
    group_index = '0;
    for (int unsigned row = 0; row < FRAME_ROWS; row++) begin
      int unsigned first_end;
      int unsigned first_word;
      first_end  = RS_N * row + SYMBOLS_PER_WORD - 2;
      first_word = first_end / SYMBOLS_PER_WORD;
      if (word_index >= WORD_INDEX_W'(first_word)
          && word_index < WORD_INDEX_W'(first_word + GROUPS_PER_ROW)) begin
        ctl.update  = 1'b1;
        ctl.carried = QUARTER_W'(SYMBOLS_PER_WORD - 1 - first_end % SYMBOLS_PER_WORD);
        group_index = GROUP_INDEX_W'(word_index - WORD_INDEX_W'(first_word));
      end
    end
    ctl.first = ctl.update && (group_index == '0);
    ctl.last  = ctl.update && (group_index == GROUP_INDEX_W'(GROUPS_PER_ROW - 1));
    return ctl;
  endfunction

  // Parity symbol n of a row is LFSR register 254 - n
  function automatic parity_sel_t decode_parity(logic [WORD_INDEX_W-1:0] word_index);
    parity_sel_t sel;
    sel = '0;
    for (int unsigned q = 0; q < SYMBOLS_PER_WORD; q++) begin
      logic [SYMBOL_POS_W-1:0] position;
      position = {word_index, QUARTER_W'(q)};
      for (int unsigned row = 0; row < FRAME_ROWS; row++) begin
        int unsigned row_start;
        row_start = RS_N * row;
        if (position >= SYMBOL_POS_W'(row_start + RS_K)
            && position < SYMBOL_POS_W'(row_start + RS_N)) begin
          sel.valid[q] = 1'b1;
          sel.index[q] = PARITY_INDEX_W'(SYMBOL_POS_W'(row_start + RS_N - 1) - position);
        end
      end
    end
    return sel;
  endfunction

  function automatic symbol_t word_symbol(logic [WORD_W-1:0] data, int unsigned quarter,
                                          int unsigned codeword);
    return data[SYMBOL_W*(CODEWORDS*quarter+codeword)+:SYMBOL_W];
  endfunction

  stage_t     [  LATENCY-2:0] stage;
  logic       [  LATENCY-2:0] stage_valid;
  group_ctl_t                 group_q;
  logic       [   WORD_W-1:0] previous_data;
  remainder_t [CODEWORDS-1:0] lfsr;
  remainder_t [CODEWORDS-1:0] lfsr_next;
  remainder_t [CODEWORDS-1:0] parity;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
      group_q        <= '0;
    end else begin
      stage_valid[0] <= in_valid_i;
      group_q        <= in_valid_i ? decode_group(in_word_index_i) : '0;
    end
  end

  always_ff @(posedge clk) begin
    stage[0].data       <= in_data_i;
    stage[0].word_index <= in_word_index_i;
    stage[0].parity     <= decode_parity(in_word_index_i);
  end

  // Group assembly and four LFSR steps
  for (genvar c = 0; c < CODEWORDS; c++) begin : g_lfsr
    symbol_t    [SYMBOLS_PER_WORD-1:0] symbols;
    symbol_t    [SYMBOLS_PER_WORD-1:0] feedback;
    remainder_t                        state;
    remainder_t                        next;

    always_comb begin
      for (int unsigned position = 0; position < SYMBOLS_PER_WORD; position++) begin
        symbols[position] = '0;
        for (int unsigned carried = 0; carried < SYMBOLS_PER_WORD; carried++) begin
          if (group_q.carried == QUARTER_W'(carried)) begin
            if (position < carried) begin
              symbols[position] =
                  word_symbol(previous_data, SYMBOLS_PER_WORD - carried + position, c);
            end else begin
              symbols[position] = word_symbol(stage[0].data, position - carried, c);
            end
          end
        end
      end
      // leading pad symbol of the row
      if (group_q.first) symbols[0] = '0;
    end

    always_comb begin
      state = group_q.first ? remainder_t'('0) : lfsr[c];
      for (int unsigned k = 0; k < SYMBOLS_PER_WORD; k++) begin
        feedback[k] = symbols[k] ^ state[RS_PARITY-1-k];
      end
      for (int unsigned i = 0; i < RS_PARITY; i++) begin
        next[i] = (i >= SYMBOLS_PER_WORD) ? state[i-SYMBOLS_PER_WORD] : '0;
        for (int unsigned k = 0; k < SYMBOLS_PER_WORD; k++) begin
          next[i] ^= gf_mul(feedback[k], RS_ENC_STEP[SYMBOLS_PER_WORD*i+k]);
        end
      end
    end

    assign lfsr_next[c] = next;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[0]) previous_data <= stage[0].data;
    if (group_q.update) lfsr <= lfsr_next;
    if (group_q.last) parity <= lfsr_next;
  end

  // Delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[LATENCY-2:1] <= '0;
    end else begin
      stage_valid[LATENCY-2:1] <= stage_valid[LATENCY-3:0];
    end
  end

  always_ff @(posedge clk) begin
    stage[LATENCY-2:1] <= stage[LATENCY-3:0];
  end

  // Parity insertion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= stage_valid[LATENCY-2];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < SYMBOLS_PER_WORD; q++) begin
      for (int unsigned c = 0; c < CODEWORDS; c++) begin
        if (CFG.rs_enable && stage[LATENCY-2].parity.valid[q]) begin
          out_data_o[SYMBOL_W*(CODEWORDS*q+c)+:SYMBOL_W] <=
              parity[c][stage[LATENCY-2].parity.index[q]];
        end else begin
          out_data_o[SYMBOL_W*(CODEWORDS*q+c)+:SYMBOL_W] <=
              stage[LATENCY-2].data[SYMBOL_W*(CODEWORDS*q+c)+:SYMBOL_W];
        end
      end
    end
    out_word_index_o <= stage[LATENCY-2].word_index;
  end

`ifndef SYNTHESIS
  logic [WORD_INDEX_W-1:0] last_index;
  logic                    last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
    end else if (in_valid_i) begin
      last_seen  <= 1'b1;
      last_index <= in_word_index_i;
    end
  end

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_i |-> in_word_index_i < WORD_INDEX_W'(FRAME_WORDS));

  // The parity register holds one row, so words must come in frame order
  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_i && last_seen |->
      in_word_index_i == ((last_index == WORD_INDEX_W'(FRAME_WORDS - 1)) ? '0 : last_index + 1'b1));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_i |-> ##LATENCY out_valid_o && out_word_index_o == $past(
      in_word_index_i, LATENCY
  ));

`endif

endmodule
