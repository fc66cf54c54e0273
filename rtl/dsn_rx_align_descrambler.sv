// Frame-synchronous descrambler for x^23 + x^18 + 1, one aligned word a cycle
module dsn_rx_align_descrambler
  import dsn_fec_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid_i,
    input  logic              first_i,
    input  logic [WORD_W-1:0] data_i,
    output logic [WORD_W-1:0] data_o
);

  localparam int unsigned LFSR_W = 23;
  localparam int unsigned MASKS = WORD_W + LFSR_W;
  localparam logic [LFSR_W-1:0] SEED = '1;

  typedef logic [MASKS-1:0][LFSR_W-1:0] mask_table_t;

  // Bit n + i of the sequence as a sum of the 23 bits from bit n on
  function automatic mask_table_t build_masks();
    mask_table_t masks;
    for (int i = 0; i < MASKS; i++) begin
      if (i < LFSR_W) begin
        masks[i] = LFSR_W'(1) << i;
      end else begin
        masks[i] = masks[i-LFSR_W] ^ masks[i-18];
      end
    end
    return masks;
  endfunction

  localparam mask_table_t MASK = build_masks();

  logic [LFSR_W-1:0] state;
  logic [LFSR_W-1:0] word_state;
  logic [LFSR_W-1:0] next_state;
  logic [WORD_W-1:0] keystream;

  assign word_state = first_i ? SEED : state;

  always_comb begin
    for (int i = 0; i < WORD_W; i++) begin
      keystream[i] = ^(MASK[i] & word_state);
    end
    for (int j = 0; j < LFSR_W; j++) begin
      next_state[j] = ^(MASK[WORD_W+j] & word_state);
    end
    // Alignment word goes unscrambled
    if (first_i) begin
      keystream[FAS_BITS-1:0] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEED;
    end else if (valid_i) begin
      state <= next_state;
    end
  end

  always_ff @(posedge clk) begin
    data_o <= data_i ^ keystream;
  end

endmodule
