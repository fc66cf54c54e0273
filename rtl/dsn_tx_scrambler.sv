// Frame-synchronous additive scrambler, x^23 + x^18 + 1 from all ones at every frame's
// first bit. The state moves 512 steps per word through a constant jump matrix, and the
// 512 key bits of a word are constant XOR taps of the state at the word's first bit.
// The state is kept for the next word ahead of time and reloaded after word 254, so the
// key does not wait for the incoming word index.
module dsn_tx_scrambler #(
    parameter type tx_word_t = dsn_fec_pkg::tx_word_t
) (
    input  logic                               clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                               rst_n,
    // verilator lint_on SYNCASYNCNET
    // Frame number, mode and chain flag are the encoders' business
    // verilator lint_off UNUSEDSIGNAL
    input  tx_word_t                           in_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               out_valid_o,
    output logic     [dsn_fec_pkg::WORD_W-1:0] out_data_o
);

  import dsn_fec_pkg::*;

  localparam int unsigned LFSR_W = 23;
  localparam int unsigned FEEDBACK_TAP = 5;  // z(n) = z(n-23) xor z(n-18)

  typedef logic [LFSR_W-1:0] state_t;
  typedef state_t [WORD_W-1:0] out_taps_t;
  typedef state_t [LFSR_W-1:0] jump_taps_t;

  // Row vector times the one-step matrix. State bit i holds z(n + i).
  function automatic state_t step_row(state_t row);
    state_t next;
    next = {row[LFSR_W-2:0], 1'b0};
    next[0] = row[LFSR_W-1];
    next[FEEDBACK_TAP] = next[FEEDBACK_TAP] ^ row[LFSR_W-1];
    return next;
  endfunction

  // Row j: taps of z(n + j) on the state at n
  function automatic out_taps_t build_out_taps();
    out_taps_t taps;
    state_t row;
    row = state_t'(1);
    for (int j = 0; j < int'(WORD_W); j++) begin
      taps[j] = row;
      row = step_row(row);
    end
    return taps;
  endfunction

  // Row i: taps of z(n + 512 + i), the state one word later
  function automatic jump_taps_t build_jump_taps();
    jump_taps_t taps;
    state_t row;
    row = state_t'(1);
    for (int j = 0; j < int'(WORD_W); j++) begin
      row = step_row(row);
    end
    for (int i = 0; i < int'(LFSR_W); i++) begin
      taps[i] = row;
      row = step_row(row);
    end
    return taps;
  endfunction

  localparam out_taps_t OUT_TAPS = build_out_taps();
  localparam jump_taps_t JUMP_TAPS = build_jump_taps();
  localparam state_t SEED = '1;

  state_t              state;
  state_t              next_state;
  logic   [WORD_W-1:0] key;
  logic                frame_start;

  always_comb begin
    for (int j = 0; j < int'(WORD_W); j++) begin
      key[j] = ^(OUT_TAPS[j] & state);
    end
    // The alignment word goes out in clear
    if (frame_start) begin
      key[FAS_BITS-1:0] = '0;
    end
    for (int i = 0; i < int'(LFSR_W); i++) begin
      next_state[i] = ^(JUMP_TAPS[i] & state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= SEED;
      frame_start <= 1'b1;
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_i.valid;
      if (in_i.valid) begin
        frame_start <= in_i.word_index == WORD_INDEX_W'(FRAME_WORDS - 1);
        state       <= (in_i.word_index == WORD_INDEX_W'(FRAME_WORDS - 1)) ? SEED : next_state;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_i.valid) begin
      out_data_o <= in_i.data ^ key;
    end
  end

`ifndef SYNTHESIS
  logic [WORD_INDEX_W-1:0] last_index;
  logic                    last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen  <= 1'b0;
      last_index <= '0;
    end else if (in_i.valid) begin
      last_seen  <= 1'b1;
      last_index <= in_i.word_index;
    end
  end

  // The state follows the word count, so words must come back in frame order
  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_i.valid |-> in_i.word_index == (!last_seen ? '0
      : (last_index == WORD_INDEX_W'(FRAME_WORDS - 1)) ? '0 : last_index + 1'b1));

  a_start_tracks_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_i.valid |-> frame_start == (in_i.word_index == '0));

  a_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_i.valid |-> !$isunknown(in_i.word_index));
`endif

endmodule
