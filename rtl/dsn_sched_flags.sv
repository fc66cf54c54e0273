// Row flags of a frozen block: row r is flagged when component r of the block's own set is
// nonzero. The flags are taken from the slot in the request cycle, then counted over two
// stages, so the pulse leaves three cycles after the request. A decoded block is protected
// only after a chain start or a settled block, and it settles when it is protected or its
// row set is all zero. That is decided in the last stage, where the block before it has
// always settled or not, because requests come in block order. A line stop since the block's
// first word takes the protection away, and so does a missed live period (the request says
// whether the block had all four). A revoke request clears the flags of a block that was
// already sent, which then stays settled only if its rows were clean. A first
// request of a decoded block whose predecessor was decoded too, or is a chain start, also
// gives the aligner a result, failed when most of its rows are nonzero, whatever its
// protection. Every first request of a decoded block sends a decoded pulse beside it.
module dsn_sched_flags #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type blk_flags_t = dsn_fec_pkg::blk_flags_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned BLOCK_SIZE = CFG.block_size,
    localparam int unsigned BLOCK_W = $clog2(dsn_fec_pkg::mf_blocks(CFG))
) (
    input logic clk,
    input logic rst_n,
    input logic request_i,
    input dsn_sched_pkg::tag_t tag_i,
    input logic [BLOCK_W-1:0] block_i,
    input dsn_sched_pkg::slot_t slot_i,
    input logic mapped_i,
    input logic decoded_i,
    input logic chain_i,
    input logic stopped_i,
    input logic full_i,
    input logic revoke_i,
    input logic [dsn_sched_pkg::SLOTS-1:0][COMPS-1:0] comp_nonzero_i,
    output blk_flags_t flags_o,
    output logic [9:0] uncorr_rows_o,
    output logic result_valid_o,
    output logic result_failed_o,
    // Every first request of a decoded block, with or without a result
    output logic block_decoded_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  // Rows are counted in 16 chunks, or in pairs in a smaller set
  localparam int unsigned CHUNKS = (COMPS >= 32) ? 16 : COMPS / 2;
  localparam int unsigned CHUNK_W = COMPS / CHUNKS;
  localparam int unsigned PART_W = $clog2(CHUNK_W + 1);
  localparam int unsigned FAIL_ROWS = BLOCK_SIZE - BLOCK_SIZE / 8 + 1;

  // Stage 1: take the flags
  logic                  valid_q;
  tag_t                  tag_q;
  logic [   BLOCK_W-1:0] block_q;
  logic                  decoded_q;
  logic                  chain_q;
  logic                  stopped_q;
  logic                  full_q;
  logic                  revoke_q;
  logic [BLOCK_SIZE-1:0] rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= request_i;
    end
  end

  logic [BLOCK_SIZE-1:0] slot_rows;

  // Slot numbers past the last slot never occur and read as zero flags
  assign slot_rows = (slot_i < slot_t'(SLOTS)) ? comp_nonzero_i[slot_i][BLOCK_SIZE-1:0] : '0;

  // A revoke can come after the slot was given to a newer block, so it reads no rows
  always_ff @(posedge clk) begin
    if (request_i) begin
      tag_q     <= tag_i;
      block_q   <= block_i;
      decoded_q <= decoded_i && mapped_i;
      chain_q   <= chain_i;
      stopped_q <= stopped_i;
      full_q    <= full_i;
      revoke_q  <= revoke_i;
      rows_q    <= (decoded_i && mapped_i && !revoke_i) ? slot_rows : '0;
    end
  end

  // Stage 2: partial counts
  logic                              count_valid_q;
  tag_t                              count_tag_q;
  logic [   BLOCK_W-1:0]             count_block_q;
  logic                              count_decoded_q;
  logic                              count_chain_q;
  logic                              count_stopped_q;
  logic                              count_full_q;
  logic                              count_revoke_q;
  logic                              count_clean_q;
  logic [BLOCK_SIZE-1:0]             count_rows_q;
  logic [    CHUNKS-1:0][PART_W-1:0] part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    count_tag_q     <= tag_q;
    count_block_q   <= block_q;
    count_decoded_q <= decoded_q;
    count_chain_q   <= chain_q;
    count_stopped_q <= stopped_q;
    count_full_q    <= full_q;
    count_revoke_q  <= revoke_q;
    count_clean_q   <= rows_q == '0;
    count_rows_q    <= rows_q;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      logic [PART_W-1:0] part;
      part = '0;
      for (int unsigned bit_index = 0; bit_index < CHUNK_W; bit_index++) begin
        if (chunk * CHUNK_W + bit_index < BLOCK_SIZE) begin
          part += PART_W'(rows_q[chunk*CHUNK_W+bit_index]);
        end
      end
      part_q[chunk] <= part;
    end
  end

  // Stage 3: protection and the pulse
  logic [TAGS-1:0]              settled_q;
  logic [TAGS-1:0]              clean_q;
  logic [TAGS-1:0]              was_decoded_q;
  logic [TAGS-1:0][BLOCK_W-1:0] settled_block_q;
  tag_t                         previous_tag;
  logic                         previous_here;
  logic                         after_settled;
  logic                         after_decoded;
  logic                         protect;
  logic [     9:0]              total;

  assign previous_tag = count_tag_q - tag_t'(32'd1);
  assign previous_here = settled_block_q[previous_tag] == count_block_q - BLOCK_W'(32'd1);
  assign after_settled = count_chain_q || (settled_q[previous_tag] && previous_here);
  assign after_decoded = count_chain_q || (was_decoded_q[previous_tag] && previous_here);
  assign protect = count_decoded_q && count_full_q && after_settled && !count_stopped_q
      && !count_revoke_q;

  always_comb begin
    total = '0;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      total += 10'(part_q[chunk]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_o       <= '0;
      uncorr_rows_o <= '0;
      settled_q     <= '0;
      clean_q       <= '0;
      was_decoded_q <= '0;
    end else begin
      flags_o.valid           <= count_valid_q;
      flags_o.block           <= count_tag_q;
      flags_o.protected_block <= protect;
      flags_o.bad_row         <= (count_valid_q && protect) ? count_rows_q : '0;
      uncorr_rows_o           <= (count_valid_q && protect) ? total : '0;
      if (count_valid_q && count_revoke_q) begin
        settled_q[count_tag_q] <= clean_q[count_tag_q];
      end else if (count_valid_q) begin
        settled_q[count_tag_q]     <= protect || (count_decoded_q && count_clean_q);
        clean_q[count_tag_q]       <= count_decoded_q && count_clean_q;
        was_decoded_q[count_tag_q] <= count_decoded_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (count_valid_q) begin
      settled_block_q[count_tag_q] <= count_block_q;
    end
  end

  // Stage 4: block result for the aligner. A block after an undecoded one gives none, because
  // the errors left in its column half would fail it on true data.
  logic       result_valid_q;
  logic       block_decoded_q;
  logic [9:0] result_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q  <= 1'b0;
      block_decoded_q <= 1'b0;
      result_valid_o  <= 1'b0;
      result_failed_o <= 1'b0;
      block_decoded_o <= 1'b0;
    end else begin
      result_valid_q  <= count_valid_q && count_decoded_q && !count_revoke_q && after_decoded;
      block_decoded_q <= count_valid_q && count_decoded_q && !count_revoke_q;
      result_valid_o  <= result_valid_q;
      result_failed_o <= result_valid_q && result_rows_q >= 10'(FAIL_ROWS);
      block_decoded_o <= block_decoded_q;
    end
  end

  always_ff @(posedge clk) begin
    result_rows_q <= total;
  end

`ifndef SYNTHESIS
  count_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flags_o.valid |-> uncorr_rows_o == 10'(unsigned'($countones(
      flags_o.bad_row
  ))));

  // A block whose flags are taken while the line is stopped, or since it stopped, is never
  // protected
  stopped_unprotected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q && (count_stopped_q || count_revoke_q) |=> !flags_o.protected_block
      && flags_o.bad_row == '0 && uncorr_rows_o == '0);

  // A block that missed one of its four live periods is never protected, but it still settles
  // when its row set is clean
  short_unprotected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q && !count_full_q |=> !flags_o.protected_block && flags_o.bad_row == '0
      && uncorr_rows_o == '0);

  short_settled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q && !count_revoke_q && count_decoded_q && count_clean_q
      |=> settled_q[flags_o.block]);

  // A result needs a decoded predecessor or a chain start
  result_after_decoded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q && !after_decoded |=> !result_valid_q);

  result_decoded_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid_o |-> block_decoded_o);

  result_failed_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_failed_o |-> result_valid_o);

  unprotected_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flags_o.valid && !flags_o.protected_block |-> flags_o.bad_row == '0);
`endif

endmodule
