// Transmit frame builder. It walks the 255 words of a frame and fills each from the
// overhead, the client FIFO head and the word taken before it, rotated by the row's
// payload offset (16, 32, 48 or 0 bytes), which is the 238-to-255 gearbox. Fill words
// and the parity region are zero. The payload count of a frame is fixed two words
// before its start, from words already in the FIFO banks, so no payload word is late.
module dsn_tx_gearbox #(
    parameter type tx_word_t = dsn_fec_pkg::tx_word_t,
    parameter int unsigned LEVEL_W = 9
) (
    input  logic                                             clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  dsn_fec_pkg::fec_mode_e                           mode_i,
    // client FIFO
    input  logic                                             head_valid_i,
    input  logic                   [dsn_fec_pkg::WORD_W-1:0] head_data_i,
    output logic                                             pop_o,
    input  logic                   [            LEVEL_W-1:0] settled_i,
    // output credit
    input  logic                                             room_i,
    output logic                                             reserve_o,
    // to the encoders
    output tx_word_t                                         enc_o,
    output dsn_fec_pkg::fec_mode_e                           announced_o,
    output dsn_fec_pkg::fec_mode_e                           applied_o,
    output logic                                             fill_event_o,
    output logic                                             frame_event_o
);

  import dsn_fec_pkg::*;

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = WORD_W / QUARTERS;
  localparam int unsigned QUARTER_BYTES = WORD_BYTES / QUARTERS;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LAST_WORD = FRAME_WORDS - 1;
  // Count of the next frame is fixed when this word is sent, after the last payload word.
  // A word that the FIFO counts here reaches its head two cycles later, in time for word 0.
  localparam int unsigned DECIDE_WORD = FRAME_WORDS - 2;
  localparam int unsigned PAYLOAD_BYTES_PER_ROW = INFO_BYTES - OH_BYTES;

  typedef struct packed {
    logic [1:0] row;
    logic [2:0] low;    // first payload quarter
    logic [2:0] high;   // quarter after the last payload quarter
    logic       fresh;  // a payload word starts in this word
  } word_ctl_t;

  // Padded to a power of two, the unused entry is empty
  typedef word_ctl_t [2**WORD_INDEX_W-1:0] ctl_table_t;
  typedef logic [QUARTERS-1:0][QUARTER_W-1:0] quarters_t;

  // Byte layout of every frame word
  function automatic ctl_table_t build_table();
    ctl_table_t table_out;
    table_out = '0;
    for (int k = 0; k < int'(FRAME_WORDS); k++) begin
      int low;
      int high;
      low = -1;
      high = -1;
      table_out[k] = '0;
      for (int b = 0; b < int'(WORD_BYTES); b++) begin
        int frame_byte;
        int row;
        int row_byte;
        frame_byte = int'(WORD_BYTES) * k + b;
        row = frame_byte / int'(ROW_BYTES);
        row_byte = frame_byte % int'(ROW_BYTES);
        if (row_byte >= int'(OH_BYTES) && row_byte < int'(INFO_BYTES)) begin
          int payload_byte;
          payload_byte = row * int'(PAYLOAD_BYTES_PER_ROW) + row_byte - int'(OH_BYTES);
          if (low < 0) low = b;
          high = b + 1;
          table_out[k].row = 2'(unsigned'(row));
          if (payload_byte % int'(WORD_BYTES) == 0) table_out[k].fresh = 1'b1;
        end
      end
      if (low >= 0) begin
        table_out[k].low  = 3'(unsigned'(low) / QUARTER_BYTES);
        table_out[k].high = 3'(unsigned'(high) / QUARTER_BYTES);
      end
    end
    return table_out;
  endfunction

  localparam ctl_table_t CTL_TABLE = build_table();

  // Quarter of the word that holds each row's overhead, the row's lane on the line
  typedef logic [FRAME_ROWS-1:0][1:0] quarter_table_t;

  function automatic quarter_table_t build_quarters();
    quarter_table_t table_out;
    for (int unsigned r = 0; r < FRAME_ROWS; r++) begin
      table_out[r] = row_lane(r);
    end
    return table_out;
  endfunction

  localparam quarter_table_t OH_QUARTER = build_quarters();

  // Quarter rotation of the payload in each row
  function automatic logic [1:0] row_shift(logic [1:0] row);
    return row + 2'd1;
  endfunction

  function automatic quarters_t rotate(quarters_t value, logic [1:0] shift);
    quarters_t rotated;
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      rotated[q] = value[2'(q)-shift];
    end
    return rotated;
  endfunction

  logic      [ WORD_INDEX_W-1:0]      word_index;
  logic      [      COUNT_W-1:0]      payload_index;
  logic      [      COUNT_W-1:0]      count;
  logic      [       WORD_W-1:0]      held;
  word_ctl_t                          ctl;

  logic                               take_client;
  logic                               emit;
  logic      [       WORD_W-1:0]      fresh_word;
  quarters_t                          fresh_rotated;
  quarters_t                          held_rotated;
  quarters_t                          assembled;
  logic      [      COUNT_W-1:0]      next_count;
  logic                               at_start;
  logic                               frame_end;

  logic      [FRAME_INDEX_W-1:0]      mfas;
  fec_mode_e                          frame_mode;
  logic                               chain_start;
  logic      [     OH_BYTES-1:0][7:0] oh_bytes;
  logic                               oh_word;
  logic      [              1:0]      oh_row;
  logic                               enc_valid;
  tx_word_t                           enc_word;

  assign ctl = CTL_TABLE[word_index];
  assign take_client = ctl.fresh && (payload_index < count);
  assign emit = room_i && (!take_client || head_valid_i);
  assign pop_o = emit && take_client;
  assign reserve_o = emit;
  assign at_start = word_index == '0;
  assign frame_end = emit && (word_index == WORD_INDEX_W'(LAST_WORD));

  assign next_count  = (settled_i > LEVEL_W'(PAYLOAD_WORDS)) ? COUNT_W'(PAYLOAD_WORDS)
      : COUNT_W'(settled_i);

  dsn_tx_overhead u_overhead (
      .clk(clk),
      .rst_n(rst_n),
      .mode_i(mode_i),
      .at_start_i(at_start),
      .take_i(emit && at_start),
      .frame_end_i(frame_end),
      .count_i(count),
      .row_i(oh_row),
      .mfas_o(mfas),
      .frame_mode_o(frame_mode),
      .chain_start_o(chain_start),
      .bytes_o(oh_bytes),
      .announced_o(announced_o),
      .applied_o(applied_o)
  );

  // Frame row whose overhead starts in this word
  always_comb begin
    oh_word = 1'b0;
    oh_row  = '0;
    for (int unsigned r = 0; r < FRAME_ROWS; r++) begin
      if (word_index == row_mark_position(r)) begin
        oh_word = 1'b1;
        oh_row  = 2'(r);
      end
    end
  end

  // Word assembly
  assign fresh_word    = take_client ? head_data_i : '0;
  assign fresh_rotated = rotate(quarters_t'(fresh_word), row_shift(ctl.row));
  assign held_rotated  = rotate(quarters_t'(held), row_shift(ctl.row));

  always_comb begin
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      assembled[q] = '0;
      if (3'(q) >= ctl.low && 3'(q) < ctl.high) begin
        if (ctl.fresh && (2'(q) >= row_shift(ctl.row))) begin
          assembled[q] = fresh_rotated[q];
        end else begin
          assembled[q] = held_rotated[q];
        end
      end
    end
    if (oh_word) begin
      assembled[OH_QUARTER[oh_row]] = QUARTER_W'(oh_bytes);
    end
  end

  // Frame position and payload count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index    <= '0;
      payload_index <= '0;
      count         <= '0;
    end else if (emit) begin
      word_index <= frame_end ? '0 : word_index + 1'b1;
      if (word_index == WORD_INDEX_W'(DECIDE_WORD)) begin
        payload_index <= '0;
        count         <= next_count;
      end else if (ctl.fresh) begin
        payload_index <= payload_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit && ctl.fresh) begin
      held <= fresh_word;
    end
  end

  // Encoder input and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid     <= 1'b0;
      fill_event_o  <= 1'b0;
      frame_event_o <= 1'b0;
    end else begin
      enc_valid     <= emit;
      fill_event_o  <= emit && ctl.fresh && !take_client;
      frame_event_o <= emit && at_start;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      enc_word.valid       <= 1'b1;
      enc_word.data        <= WORD_W'(assembled);
      enc_word.word_index  <= word_index;
      enc_word.frame_index <= mfas;
      enc_word.mode        <= frame_mode;
      enc_word.chain_start <= chain_start;
    end
  end

  always_comb begin
    enc_o       = enc_word;
    enc_o.valid = enc_valid;
  end

`ifndef SYNTHESIS
  logic [WORD_INDEX_W-1:0] last_index;
  logic                    last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen  <= 1'b0;
      last_index <= '0;
    end else if (enc_o.valid) begin
      last_seen  <= 1'b1;
      last_index <= enc_o.word_index;
    end
  end

  // Frames are exactly 255 words in order, the first after reset starts at 0
  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_o.valid |-> enc_o.word_index == (!last_seen ? '0
      : (last_index == WORD_INDEX_W'(LAST_WORD)) ? '0 : last_index + 1'b1));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= PAYLOAD_WORDS);

  a_payload_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(payload_index) <= PAYLOAD_WORDS);

  // Words promised to a frame are settled two words ahead, so the head is never late
  a_head_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) room_i && take_client |-> head_valid_i);

  a_all_payload_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && (word_index == WORD_INDEX_W'(DECIDE_WORD)) |-> 32'(payload_index) == PAYLOAD_WORDS);
`endif

endmodule
