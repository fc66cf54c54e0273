// Transmit overhead: multiframe counter, the two-stage mode shadow and the overhead bytes
// of each frame row. The mode register is taken when word 0 of a multiframe's first frame
// is sent, and the values of that word are driven through so it carries them already.
module dsn_tx_overhead (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  dsn_fec_pkg::fec_mode_e                                       mode_i,
    input  logic                                                         at_start_i,
    input  logic                                                         take_i,
    input  logic                                                         frame_end_i,
    input  logic                   [                           7:0]      count_i,
    input  logic                   [                           1:0]      row_i,
    output logic                   [dsn_fec_pkg::FRAME_INDEX_W-1:0]      mfas_o,
    output dsn_fec_pkg::fec_mode_e                                       frame_mode_o,
    output logic                                                         chain_start_o,
    output logic                   [     dsn_fec_pkg::OH_BYTES-1:0][7:0] bytes_o,
    output dsn_fec_pkg::fec_mode_e                                       announced_o,
    output dsn_fec_pkg::fec_mode_e                                       applied_o
);

  import dsn_fec_pkg::*;

  logic      [FRAME_INDEX_W-1:0] mfas;
  logic                          first;
  fec_mode_e                     announced;
  fec_mode_e                     applied;
  logic                          chain;

  logic                          mf_start;
  fec_mode_e                     announced_now;
  fec_mode_e                     applied_now;
  logic                          chain_now;

  // Shadows as seen by the word being built
  assign mf_start = at_start_i && (mfas == '0);

  always_comb begin
    announced_now = announced;
    applied_now   = applied;
    chain_now     = chain;
    if (mf_start) begin
      announced_now = mode_i;
      applied_now   = first ? mode_i : announced;
      chain_now     = (applied_now == MODE_STAIRCASE) && (first || (applied == MODE_RS));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mfas      <= '0;
      first     <= 1'b1;
      announced <= MODE_STAIRCASE;
      applied   <= MODE_STAIRCASE;
      chain     <= 1'b0;
    end else begin
      if (take_i && mf_start) begin
        first     <= 1'b0;
        announced <= announced_now;
        applied   <= applied_now;
        chain     <= chain_now;
      end
      if (frame_end_i) begin
        mfas <= (mfas == FRAME_INDEX_W'(MF_FRAMES - 1)) ? '0 : mfas + 1'b1;
      end
    end
  end

  assign mfas_o        = mfas;
  assign frame_mode_o  = applied_now;
  assign chain_start_o = chain_now && (mfas == '0);

  // Before the first frame both shadows follow the register
  assign announced_o   = first ? mode_i : announced;
  assign applied_o     = first ? mode_i : applied;

  // Overhead of row_i. Rows 1 to 3 carry their lane alignment word and a copy of the MFAS.
  always_comb begin
    bytes_o = '0;
    for (int unsigned b = 0; b < FAS_BITS / 8; b++) begin
      bytes_o[b] = LANE_ALIGN_WORD[row_i][8*b+:8];
    end
    bytes_o[OH_MFAS_BYTE] = mfas;
    if (row_i == '0) begin
      bytes_o[OH_MODE_BYTE]  = (announced_now == MODE_RS) ? OH_MODE_RS : OH_MODE_STAIRCASE;
      bytes_o[OH_COUNT_BYTE] = count_i;
    end
  end

`ifndef SYNTHESIS
  a_mfas_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mfas) < MF_FRAMES);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> 32'(count_i) <= PAYLOAD_WORDS);

  a_take_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> at_start_i);
`endif

endmodule
