// Syndromes S0..S15 of the 16 interleaved codewords of each frame row, four symbols per
// codeword a word. A word at a row boundary splits into the old row's tail and the new
// row's head. The tail is folded in as if the missing symbols were zero, and the extra
// factor alpha^(s i) is taken out in the next stage.
module dsn_rs_syndrome #(
    parameter type word_t = dsn_fec_pkg::rx_word_t
) (
    input logic clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    // The word type can carry fields that this unit ignores
    // verilator lint_off UNUSEDSIGNAL
    input word_t in_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [dsn_fec_pkg::WIN_ADDR_W-1:0] in_addr_i,
    output logic syndrome_valid_o,
    output dsn_rs_pkg::syndrome_set_t syndrome_o,
    output dsn_rs_pkg::rs_row_info_t row_info_o
);

  import dsn_fec_pkg::*;
  import dsn_rs_pkg::*;

  typedef struct packed {
    logic                   has_end;
    logic                   has_start;
    logic [QUARTER_W-1:0]   end_quarter;
    logic [QUARTER_W-1:0]   start_quarter;
    logic [FRAME_ROW_W-1:0] end_row;
  } boundary_t;

  function automatic boundary_t decode_boundary(logic [WORD_INDEX_W-1:0] word_index);
    boundary_t boundary;
    boundary = '0;
    for (int unsigned row = 0; row < FRAME_ROWS; row++) begin
      int unsigned first_symbol;
      int unsigned last_symbol;
      first_symbol = RS_N * row;
      last_symbol  = first_symbol + RS_N - 1;
      if (word_index == WORD_INDEX_W'(first_symbol / SYMBOLS_PER_WORD)) begin
        boundary.has_start     = 1'b1;
        boundary.start_quarter = QUARTER_W'(first_symbol);
      end
      if (word_index == WORD_INDEX_W'(last_symbol / SYMBOLS_PER_WORD)) begin
        boundary.has_end     = 1'b1;
        boundary.end_quarter = QUARTER_W'(last_symbol);
        boundary.end_row     = FRAME_ROW_W'(row);
      end
    end
    return boundary;
  endfunction

  // Input stage
  logic                          in_valid_q;
  logic      [       WORD_W-1:0] data_q;
  logic      [   WIN_ADDR_W-1:0] addr_q;
  logic      [FRAME_INDEX_W-1:0] frame_index_q;
  boundary_t                     boundary_q;
  logic                          decodable_q;
  logic                          contiguous_q;
  logic      [ WORD_INDEX_W-1:0] last_index;
  logic                          last_seen;
  logic      [ WORD_INDEX_W-1:0] next_index;
  logic      [  FRAME_TAG_W-1:0] arrived_frames;

  assign next_index = (last_index == WORD_INDEX_W'(FRAME_WORDS - 1)) ? '0 : last_index + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q     <= 1'b0;
      last_seen      <= 1'b0;
      last_index     <= '0;
      boundary_q     <= '0;
      decodable_q    <= 1'b0;
      contiguous_q   <= 1'b0;
      arrived_frames <= '0;
    end else begin
      in_valid_q <= in_i.valid;
      if (in_i.valid) begin
        // The deframer counts the same frame starts as they depart, and a row's flags are
        // looked up by this count, so it must see every valid word that the window stores
        if (in_i.word_index == '0) arrived_frames <= arrived_frames + 1'b1;
        last_seen    <= 1'b1;
        last_index   <= in_i.word_index;
        boundary_q   <= decode_boundary(in_i.word_index);
        decodable_q  <= (in_i.mode == MODE_RS) && in_i.mf_locked;
        // a flush comes before the word that arrives with it
        contiguous_q <= last_seen && !in_i.flush && (in_i.word_index == next_index);
      end else if (in_i.flush) begin
        last_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_i.valid) begin
      data_q        <= in_i.data;
      addr_q        <= in_addr_i;
      frame_index_q <= in_i.frame_index;
    end
  end

  // Quarter masks
  logic [SYMBOLS_PER_WORD-1:0] old_mask;
  logic [SYMBOLS_PER_WORD-1:0] new_mask;

  always_comb begin
    for (int unsigned q = 0; q < SYMBOLS_PER_WORD; q++) begin
      if (boundary_q.has_end) begin
        old_mask[q] = (QUARTER_W'(q) <= boundary_q.end_quarter);
      end else begin
        old_mask[q] = !boundary_q.has_start;
      end
      new_mask[q] = boundary_q.has_start && (QUARTER_W'(q) >= boundary_q.start_quarter);
    end
  end

  // Horner step over four symbols
  syndrome_set_t accumulator;
  syndrome_set_t old_sum;
  syndrome_set_t new_sum;

  for (genvar c = 0; c < CODEWORDS; c++) begin : g_horner
    symbol_t [RS_PARITY-1:0] old_value;
    symbol_t [RS_PARITY-1:0] new_value;

    always_comb begin
      for (int unsigned i = 0; i < RS_PARITY; i++) begin
        old_value[i] = gf_mul(accumulator[c][i], alpha_pow(SYMBOLS_PER_WORD * i));
        new_value[i] = '0;
        for (int unsigned q = 0; q < SYMBOLS_PER_WORD; q++) begin
          symbol_t term;
          term = gf_mul(data_q[SYMBOL_W*(CODEWORDS*q+c)+:SYMBOL_W],
                        alpha_pow((SYMBOLS_PER_WORD - 1 - q) * i));
          if (old_mask[q]) old_value[i] ^= term;
          if (new_mask[q]) new_value[i] ^= term;
        end
      end
    end

    assign old_sum[c] = old_value;
    assign new_sum[c] = new_value;
  end

  // Row tracking
  logic                           row_open;
  logic                           row_complete;
  logic          [WIN_ADDR_W-1:0] row_base_addr;
  logic                           raw_valid;
  syndrome_set_t                  raw_syndrome;
  logic          [ QUARTER_W-1:0] raw_shift;
  rs_row_info_t                   raw_info;

  assign row_complete = in_valid_q && boundary_q.has_end && row_open && decodable_q && contiguous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open  <= 1'b0;
      raw_valid <= 1'b0;
    end else begin
      raw_valid <= row_complete;
      if (in_valid_q) begin
        if (boundary_q.has_start) begin
          row_open <= decodable_q;
        end else begin
          row_open <= row_open && decodable_q && contiguous_q && !boundary_q.has_end;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      accumulator <= boundary_q.has_start ? new_sum : old_sum;
      if (boundary_q.has_start) row_base_addr <= addr_q;
    end
    if (row_complete) begin
      raw_syndrome         <= old_sum;
      raw_shift            <= QUARTER_W'(SYMBOLS_PER_WORD - 1) - boundary_q.end_quarter;
      raw_info.base_addr   <= row_base_addr;
      raw_info.frame_index <= frame_index_q;
      raw_info.frame_tag   <= arrived_frames;
      raw_info.frame_row   <= boundary_q.end_row;
    end
  end

  // Remove the zero-tail factor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome_valid_o <= 1'b0;
    end else begin
      syndrome_valid_o <= raw_valid;
    end
  end

  syndrome_set_t scaled;

  for (genvar c = 0; c < CODEWORDS; c++) begin : g_scale
    always_comb begin
      for (int unsigned i = 0; i < RS_PARITY; i++) begin
        scaled[c][i] = raw_syndrome[c][i];
        for (int unsigned shift = 1; shift < SYMBOLS_PER_WORD; shift++) begin
          if (raw_shift == QUARTER_W'(shift)) begin
            scaled[c][i] = gf_mul(raw_syndrome[c][i], alpha_pow(RS_N - (shift * i) % RS_N));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (raw_valid) begin
      syndrome_o <= scaled;
      row_info_o <= raw_info;
    end
  end


`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_i.valid |-> in_i.word_index < WORD_INDEX_W'(FRAME_WORDS));

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_i.valid |-> in_addr_i < WIN_ADDR_W'(WIN_WORDS));

  // A decodable row spans at least 63 words, so row ends are that far apart
  a_row_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) row_complete |=> !row_complete [* 60]);

`endif

endmodule
