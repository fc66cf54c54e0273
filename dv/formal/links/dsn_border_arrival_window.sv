// Receive word stream as the arrival unit and the window memory both take it from the aligner
module dsn_border_arrival_window
  import dsn_fec_pkg::*;
  import dsn_link_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter int unsigned ROLE = LINK_SIM,
    // Fewest cycles from one valid word to the next. A proof may take fewer, which the
    // configuration's gap implies.
    parameter int unsigned GAP = CFG.word_gap
) (
    input logic     clk,
    // The concurrent forms sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    // Data, indices, mode and the flush are the words themselves and carry no promise here
    // verilator lint_off UNUSEDSIGNAL
    input rx_word_t word,
    // verilator lint_on UNUSEDSIGNAL
    input logic     arrival_ahead
);

  `include "dsn_link_defs.svh"

  // The aligner drives this border, so only a simulation checks it
  localparam bit CHECKED = ROLE == LINK_SIM;
  localparam int unsigned WORDS = win_words(CFG);
  localparam int unsigned ADDR_W = $clog2(WORDS);

  // Window address of the next word: every valid word takes the next one, from 0 after reset
  logic [ADDR_W-1:0] next_addr;
  logic [       1:0] ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr <= '0;
      ahead_q   <= '0;
    end else begin
      if (word.valid) begin
        next_addr <= (next_addr == ADDR_W'(WORDS - 1)) ? '0 : next_addr + 1'b1;
      end
      ahead_q <= {ahead_q[0], arrival_ahead};
    end
  end

  // Cycles since the last valid word, up to the gap
  localparam int unsigned SINCE_W = $clog2(GAP + 1);

  logic               seen;
  logic [SINCE_W-1:0] since;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen  <= 1'b0;
      since <= '0;
    end else if (word.valid) begin
      seen  <= 1'b1;
      since <= SINCE_W'(1);
    end else if (since < SINCE_W'(GAP)) begin
      since <= since + 1'b1;
    end
  end

  `DSN_BORDER_PROP(addr_next, CHECKED, !word.valid || word.addr == next_addr)
  `DSN_BORDER_PROP(word_gap, CHECKED, !word.valid || !seen || since >= SINCE_W'(GAP))
  `DSN_BORDER_PROP(valid_ahead, CHECKED, word.valid == ahead_q[1])

endmodule
