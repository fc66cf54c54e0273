// Receive word stream as the arrival unit and the window memory both take it from the aligner
module dsn_border_arrival_window
  import dsn_fec_pkg::*;
  import dsn_link_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter int unsigned ROLE = LINK_SIM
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

  `DSN_BORDER_PROP(addr_next, CHECKED, !word.valid || word.addr == next_addr)
  `DSN_BORDER_PROP(valid_ahead, CHECKED, word.valid == ahead_q[1])

endmodule
