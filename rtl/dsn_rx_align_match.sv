// Exact alignment-word match at every bit offset of the last two valid line words
module dsn_rx_align_match
  import dsn_fec_pkg::*;
(
    input  logic                clk,
    input  logic [2*WORD_W-1:0] window_i,
    output logic [  WORD_W-1:0] match_o
);

  // Offset j tests window bits j+1 to j+48, so j = 511 lies wholly in the newer word
  always_ff @(posedge clk) begin
    for (int j = 0; j < WORD_W; j++) begin
      match_o[j] <= (window_i[j+1+:FAS_BITS] == FAS_VALUE);
    end
  end

endmodule
