// Transmit error inserter, one register stage on the line. Each bit is inverted with
// probability RATE / 65,536. A 521-bit LFSR (x^521 + x^32 + 1) gives 512 fresh bits a
// word, and every bit lane draws its 16 random bits from that pool at fixed offsets
// whose differences are all distinct, so two lanes share at most one pool bit.
module dsn_err_inserter #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG
) (
    input  logic                           clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [                   15:0] rate_i,
    input  logic                           enable_i,
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  logic [dsn_fec_pkg::WORD_W-1:0] in_data_i,
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output logic [dsn_fec_pkg::WORD_W-1:0] out_data_o
);

  import dsn_fec_pkg::*;

  localparam int unsigned LFSR_W = 521;
  localparam int unsigned LFSR_TAP = 489;  // z(n) = z(n-521) xor z(n-489)
  localparam int TAP = int'(LFSR_TAP);
  localparam int TAP_GAP = int'(LFSR_W - LFSR_TAP);
  localparam int unsigned RATE_W = 16;
  localparam int unsigned POOL_W = WORD_W;

  typedef int unsigned offsets_t[RATE_W];

  // Greedy ruler modulo the pool width: every difference of two offsets is distinct
  function automatic offsets_t build_offsets();
    offsets_t offsets;
    logic [POOL_W-1:0] used;
    int count;
    used = '0;
    offsets[0] = 0;
    count = 1;
    for (int candidate = 1; candidate < int'(POOL_W); candidate++) begin
      logic [POOL_W-1:0] seen;
      logic fits;
      fits = count < int'(RATE_W);
      seen = '0;
      for (int m = 0; m < int'(RATE_W); m++) begin
        if (m < count) begin
          int up;
          int down;
          up   = (candidate - int'(offsets[m]) + int'(POOL_W)) % int'(POOL_W);
          down = (int'(offsets[m]) - candidate + int'(POOL_W)) % int'(POOL_W);
          if (used[up] || used[down] || seen[up] || seen[down] || up == down) fits = 1'b0;
          seen[up]   = 1'b1;
          seen[down] = 1'b1;
        end
      end
      if (fits) begin
        used = used | seen;
        offsets[count] = unsigned'(candidate);
        count++;
      end
    end
    return offsets;
  endfunction

  localparam offsets_t OFFSETS = build_offsets();

  // Seed from splitmix64. A trinomial LFSR diffuses slowly, and a regular seed such as
  // A5A5... left lanes next to each other flipping together several times too often.
  function automatic logic [LFSR_W-1:0] build_seed();
    logic [LFSR_W-1:0] seed;
    logic [63:0] state;
    logic [63:0] mixed;
    state = '0;
    seed  = '0;
    for (int w = 0; w < int'((LFSR_W + 63) / 64); w++) begin
      state = state + 64'h9E37_79B9_7F4A_7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed = mixed ^ (mixed >> 31);
      for (int i = 0; i < 64; i++) begin
        if (64 * w + i < int'(LFSR_W)) seed[64*w+i] = mixed[i];
      end
    end
    return seed;
  endfunction

  localparam logic [LFSR_W-1:0] SEED = build_seed();

  // State bit i holds z(n - 521 + i), the newest bit on top
  logic [LFSR_W-1:0] lfsr;
  logic [POOL_W-1:0] pool;
  logic [RATE_W-1:0] rate;
  logic [WORD_W-1:0] flip;
  logic              take;

  always_comb begin
    for (int j = 0; j < int'(POOL_W); j++) begin
      if (j < TAP) begin
        pool[j] = lfsr[j] ^ lfsr[j+TAP_GAP];
      end else begin
        pool[j] = lfsr[j] ^ lfsr[j-TAP] ^ lfsr[j-TAP+TAP_GAP];
      end
    end
  end

  // Bernoulli draw per lane: the rate bit picked by the highest set random bit, which is
  // one with probability sum of rate[i] * 2^(i-16)
  assign rate = enable_i ? rate_i : '0;

  always_comb begin
    for (int b = 0; b < int'(WORD_W); b++) begin
      logic draw;
      draw = 1'b0;
      for (int i = 0; i < int'(RATE_W); i++) begin
        if (pool[(b+int'(OFFSETS[i]))%int'(POOL_W)]) begin
          draw = rate[i];
        end
      end
      flip[b] = draw;
    end
  end

  assign in_ready_o = !out_valid_o || out_ready_i;
  assign take = in_valid_i && in_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
      lfsr        <= SEED;
    end else begin
      if (in_ready_o) begin
        out_valid_o <= in_valid_i;
      end
      if (take) begin
        lfsr <= {pool, lfsr[LFSR_W-1:POOL_W]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_data_o <= in_data_i ^ flip;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.err_ins_enable)
    else $error("error inserter instantiated in a build without it");
    for (int i = 1; i < int'(RATE_W); i++) begin
      assert (OFFSETS[i] > OFFSETS[i-1])
      else $error("pool offsets not found");
    end
    for (int i = 0; i < int'(RATE_W); i++) begin
      for (int j = 0; j < int'(RATE_W); j++) begin
        for (int k = 0; k < int'(RATE_W); k++) begin
          for (int l = 0; l < int'(RATE_W); l++) begin
            if (i != j && k != l && (i != k || j != l)) begin
              assert ((OFFSETS[i] - OFFSETS[j]) % POOL_W != (OFFSETS[k] - OFFSETS[l]) % POOL_W)
              else $error("pool offsets share a difference");
            end
          end
        end
      end
    end
  end

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid_o);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  a_clean_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |-> flip == '0);

  a_lfsr_alive :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr != '0);
`endif

endmodule
