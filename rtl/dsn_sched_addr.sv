// Data-flip mapper. A flip at (block, row, bit) becomes a window address and word bit: the
// row's multiframe slot is the block's first slot plus the row, which lies in the block's
// first frame or one of the next two, and the frame's word 0 address was recorded on arrival.
// Mapped groups wait in a buffer for the window memory.
module dsn_sched_addr #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned DEPTH = 8,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    parameter type result_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned COMP_W = $clog2(COMPS),
    localparam int unsigned BLOCK_SIZE = CFG.block_size,
    localparam int unsigned FLIPS_PER_COMP = CFG.t,
    localparam int unsigned GROUP_FLIPS = LANES * FLIPS_PER_COMP,
    localparam int unsigned BLOCK_ROW_W = $clog2(BLOCK_SIZE),
    localparam int unsigned SIGMA_W = $clog2(dsn_fec_pkg::frame_slots(CFG)),
    localparam int unsigned FRAME_INDEX_W = $clog2(CFG.mf_frames),
    localparam int unsigned MF_FRAMES = CFG.mf_frames,
    localparam int unsigned FRAME_BASES = dsn_fec_pkg::frame_bases(CFG),
    localparam int unsigned BASE_W = $clog2(FRAME_BASES),
    localparam int unsigned WORD_INDEX_W = $clog2(dsn_fec_pkg::frame_words(CFG)),
    localparam int unsigned WORD_BIT_W = $clog2(CFG.word_width),
    localparam int unsigned WIN_WORDS = dsn_fec_pkg::win_words(CFG),
    localparam int unsigned WIN_ADDR_W = $clog2(WIN_WORDS)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // The mapper reads the flips, the block and the group of a result only.
    // verilator lint_off UNUSEDSIGNAL
    input  result_t                                              result_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [dsn_sched_pkg::TAGS-1:0][FRAME_INDEX_W-1:0] rec_frame_i,
    input  logic    [dsn_sched_pkg::TAGS-1:0][      SIGMA_W-1:0] rec_sigma_i,
    input  logic    [        FRAME_BASES-1:0][   WIN_ADDR_W-1:0] frame_base_i,
    output flip_t   [        GROUP_FLIPS-1:0]                    flip_o,
    output logic                                                 flip_valid_o,
    input  logic                                                 flip_ready_i,
    output logic                                                 done_o,
    output logic                                                 empty_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned FLIPS = GROUP_FLIPS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned POS_W = WORD_INDEX_W + WORD_BIT_W;

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_check
    $error("dsn_sched_addr depth must be a power of two");
  end

  typedef struct packed {
    logic                     valid;
    logic [FRAME_INDEX_W-1:0] frame;
    logic [SIGMA_W-1:0]       sigma;
    logic [BLOCK_ROW_W-1:0]   column;
  } place_t;

  // Stage 1: frame and slot of every flip
  place_t [FLIPS-1:0] place_q;
  logic               stage1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= result_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned flip = 0; flip < FLIPS_PER_COMP; flip++) begin
        logic [ COMP_POS_W-1:0] position;
        logic [     COMP_W-1:0] component;
        tag_t                   block;
        logic [BLOCK_ROW_W-1:0] row;
        logic [    SIGMA_W+1:0] slot;
        logic [FRAME_INDEX_W:0] frame;
        position  = result_i.flip_position[lane][flip];
        component = {result_i.group, LANE_W'(lane)};
        if (position < COMP_POS_W'(BLOCK_SIZE)) begin
          block = result_i.tag - tag_t'(32'd1);
          row   = position[BLOCK_ROW_W-1:0];
          place_q[lane*FLIPS_PER_COMP+flip].column <= component;
        end else begin
          block = result_i.tag;
          row   = component;
          place_q[lane*FLIPS_PER_COMP+flip].column <= BLOCK_ROW_W'(position - COMP_POS_W'(BLOCK_SIZE));
        end
        slot = (SIGMA_W + 2)'(rec_sigma_i[block]) + (SIGMA_W + 2)'(row);
        frame = (FRAME_INDEX_W + 1)'(rec_frame_i[block]) + (FRAME_INDEX_W + 1)'(slot[SIGMA_W+1:SIGMA_W]);
        if (frame >= (FRAME_INDEX_W + 1)'(MF_FRAMES)) frame -= (FRAME_INDEX_W + 1)'(MF_FRAMES);
        place_q[lane*FLIPS_PER_COMP+flip].valid <= result_i.flip_valid[lane][flip];
        place_q[lane*FLIPS_PER_COMP+flip].frame <= frame[FRAME_INDEX_W-1:0];
        place_q[lane*FLIPS_PER_COMP+flip].sigma <= slot[SIGMA_W-1:0];
      end
    end
  end

  // Stage 2: window address and bit
  flip_t [FLIPS-1:0] mapped;

  always_comb begin
    for (int unsigned flip = 0; flip < FLIPS; flip++) begin
      logic [   POS_W-1:0] position;
      logic [WIN_ADDR_W:0] address;
      position = POS_W'(slot_bit_place(CFG, 32'(place_q[flip].sigma), 32'(place_q[flip].column)));
      address = (WIN_ADDR_W + 1)'(frame_base_i[place_q[flip].frame[BASE_W-1:0]])
          + (WIN_ADDR_W + 1)'(position[POS_W-1:WORD_BIT_W]);
      if (address >= (WIN_ADDR_W + 1)'(WIN_WORDS)) address -= (WIN_ADDR_W + 1)'(WIN_WORDS);
      mapped[flip].valid = place_q[flip].valid;
      mapped[flip].addr = address[WIN_ADDR_W-1:0];
      mapped[flip].bit_index = position[WORD_BIT_W-1:0];
    end
  end

  // Group buffer
  flip_t [  DEPTH-1:0][FLIPS-1:0] buffer_q;
  logic  [  DEPTH-1:0]            any_q;
  logic  [  PTR_W-1:0]            head_q;
  logic  [  PTR_W-1:0]            tail_q;
  logic  [LEVEL_W-1:0]            level_q;
  logic                           pop;
  logic                           head_any;

  assign head_any = any_q[head_q];
  assign pop = level_q != '0 && (!head_any || flip_ready_i);

  always_ff @(posedge clk) begin
    if (stage1_q) begin
      buffer_q[tail_q] <= mapped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
      done_o  <= 1'b0;
    end else begin
      if (stage1_q) begin
        any_q[tail_q] <= mapped_any(mapped);
      end
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(stage1_q);
      level_q <= level_q + LEVEL_W'(stage1_q) - LEVEL_W'(pop);
      done_o  <= pop;
    end
  end

  function automatic logic mapped_any(flip_t [FLIPS-1:0] flips);
    logic any;
    any = 1'b0;
    for (int unsigned flip = 0; flip < FLIPS; flip++) begin
      any |= flips[flip].valid;
    end
    return any;
  endfunction

  assign flip_valid_o = level_q != '0 && head_any;
  assign flip_o       = buffer_q[head_q];
  assign empty_o      = level_q == '0 && !stage1_q;

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_q |-> level_q < LEVEL_W'(DEPTH) || pop);

  // Offered flips hold until taken
  flip_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_valid_o && !flip_ready_i |=> flip_valid_o && $stable(
      flip_o
  ));

  flip_bits_a :
  assert property (@(posedge clk) disable iff (!rst_n) flip_valid_o |-> mapped_in_range(flip_o));

  function automatic logic mapped_in_range(flip_t [FLIPS-1:0] flips);
    for (int unsigned flip = 0; flip < FLIPS; flip++) begin
      if (flips[flip].valid && flips[flip].addr >= WIN_ADDR_W'(WIN_WORDS)) return 1'b0;
    end
    return 1'b1;
  endfunction
`endif

endmodule
