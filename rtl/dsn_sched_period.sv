// Period and block tracking of the staircase window.
// Block starts and completions are found from each word's MFAS and word index. In the line
// frame, frame f holds block row (256 f) mod 510 at its first slot, so a block starts only in
// frame 0 and in odd frames, and in the small layout every frame is one block. Each block gets
// a record by its tag and a store slot, is frozen at period starts by age or departure time,
// and has its row flags requested exactly once. A block also records
// whether the line stopped between its first word and its departure, which takes its
// protection away, and a block whose flags went out before such a stop gets a second request
// at its departure that revokes them. Protection also needs four live periods, so a block
// records whether the sequencer found its set live at d = 0 and whether it was still open at
// the period start where it is at d = 3.
module dsn_sched_period #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type col_load_t = dsn_fec_pkg::col_load_t,
    parameter type blk_event_t = dsn_fec_pkg::blk_event_t,
    localparam int unsigned BLOCK_SIZE = CFG.block_size,
    localparam int unsigned BLOCK_W = $clog2(dsn_fec_pkg::mf_blocks(CFG)),
    localparam int unsigned SIGMA_W = $clog2(dsn_fec_pkg::frame_slots(CFG)),
    localparam int unsigned FRAME_INDEX_W = $clog2(CFG.mf_frames),
    localparam int unsigned MF_FRAMES = CFG.mf_frames,
    localparam int unsigned FRAME_BASES = dsn_fec_pkg::frame_bases(CFG),
    localparam int unsigned BASE_W = $clog2(FRAME_BASES),
    localparam int unsigned WORD_INDEX_W = $clog2(dsn_fec_pkg::frame_words(CFG)),
    localparam int unsigned WORD_BIT_W = $clog2(CFG.word_width),
    localparam int unsigned WIN_WORDS = dsn_fec_pkg::win_words(CFG),
    localparam int unsigned WIN_ADDR_W = $clog2(WIN_WORDS),
    localparam int unsigned LATENCY_W = dsn_fec_pkg::latency_width(CFG),
    localparam int unsigned T_SCHED = dsn_fec_pkg::t_sched(CFG),
    localparam int unsigned T_STOP = dsn_fec_pkg::t_stop(CFG),
    localparam int unsigned FLAGS_LEAD = dsn_fec_pkg::f_lead(CFG)
) (
    input logic clk,
    input logic rst_n,
    // Only the framing fields of the word and the tag of the column load are read here.
    // verilator lint_off UNUSEDSIGNAL
    input rx_word_t word_i,
    input blk_event_t complete_i,
    input col_load_t col_load_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LATENCY_W-1:0] latency_i,
    // set k found live by the sequencer
    input logic newest_live_i,
    input dsn_sched_pkg::tag_t newest_live_tag_i,
    output dsn_sched_pkg::cycle_t cycle_o,
    // period start, after freezing
    output logic period_start_o,
    output dsn_sched_pkg::cycle_t period_cycle_o,
    output dsn_sched_pkg::tag_t newest_tag_o,
    output logic flush_o,
    // block records by tag
    output logic [dsn_sched_pkg::TAGS-1:0] rec_valid_o,
    output logic [dsn_sched_pkg::TAGS-1:0][BLOCK_W-1:0] rec_block_o,
    output logic [dsn_sched_pkg::TAGS-1:0] rec_protected_o,
    output logic [dsn_sched_pkg::TAGS-1:0] rec_sound_o,
    output logic [dsn_sched_pkg::TAGS-1:0] rec_chain_o,
    output logic [dsn_sched_pkg::TAGS-1:0] rec_frozen_o,
    output logic [dsn_sched_pkg::TAGS-1:0] rec_complete_o,
    output dsn_sched_pkg::cycle_t [dsn_sched_pkg::TAGS-1:0] rec_complete_cycle_o,
    output logic [dsn_sched_pkg::TAGS-1:0] rec_loaded_o,
    output logic [dsn_sched_pkg::TAGS-1:0][FRAME_INDEX_W-1:0] rec_frame_o,
    output logic [dsn_sched_pkg::TAGS-1:0][SIGMA_W-1:0] rec_sigma_o,
    // slots
    output dsn_sched_pkg::slot_t [dsn_sched_pkg::TAGS-1:0] tag_slot_o,
    output logic [dsn_sched_pkg::TAGS-1:0] tag_mapped_o,
    output dsn_sched_pkg::slot_t arriving_slot_o,
    output logic clear_valid_o,
    output dsn_sched_pkg::slot_t clear_slot_o,
    output logic col_valid_o,
    output dsn_sched_pkg::slot_t col_slot_o,
    // frames
    output logic [FRAME_BASES-1:0][WIN_ADDR_W-1:0] frame_base_o,
    // row flags requests
    output logic flag_valid_o,
    output dsn_sched_pkg::tag_t flag_tag_o,
    output dsn_sched_pkg::slot_t flag_slot_o,
    output logic flag_mapped_o,
    output logic flag_decoded_o,
    output logic [BLOCK_W-1:0] flag_block_o,
    output logic flag_chain_o,
    output logic flag_stopped_o,
    output logic flag_full_o,
    output logic flag_revoke_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned POS_W = WORD_INDEX_W + WORD_BIT_W;
  localparam int unsigned LAST_FRAME = MF_FRAMES - 1;
  localparam int unsigned LAST_ROW = BLOCK_SIZE - 1;
  localparam int unsigned LAST_BLOCK = dsn_fec_pkg::mf_blocks(CFG) - 1;

  localparam int unsigned FRAME_SLOTS = dsn_fec_pkg::frame_slots(CFG);

  // The block starts of a frame are worked out in closed form for the two layouts below
  localparam bit ONE_BLOCK_FRAME = FRAME_SLOTS == BLOCK_SIZE;
  localparam bit LINE_FRAME = 2 * FRAME_SLOTS == BLOCK_SIZE + 2 && FRAME_SLOTS == 256
      && MF_FRAMES == 255;

  if (!ONE_BLOCK_FRAME && !LINE_FRAME) begin : g_layout_check
    $error("dsn_sched_period has no block starts for this frame layout");
  end

  // Cycle counter
  cycle_t cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + cycle_t'(32'd1);
    end
  end

  assign cycle_o = cycle_q;

  // Line stop. The count saturates one short of T_STOP, so the line is stopped in the cycle
  // that would make it T_STOP, and in every quiet cycle after it.
  localparam int unsigned IDLE_W = $clog2(T_STOP);
  localparam logic [IDLE_W-1:0] IDLE_FULL = IDLE_W'(T_STOP - 1);

  logic [IDLE_W-1:0] idle_q;
  logic              line_stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (word_i.valid) begin
      idle_q <= '0;
    end else if (idle_q != IDLE_FULL) begin
      idle_q <= idle_q + IDLE_W'(32'd1);
    end
  end

  assign line_stopped = !word_i.valid && idle_q == IDLE_FULL;

  // Block start and completion words of this frame
  logic [FRAME_INDEX_W-1:0] frame;
  logic                     word_locked;
  logic                     frame_has_start;
  logic                     frame_has_complete;
  logic [      SIGMA_W-1:0] start_sigma;
  logic [      SIGMA_W-1:0] complete_sigma;
  logic [      BLOCK_W-1:0] start_block;
  logic [      BLOCK_W-1:0] complete_block;
  // The bit inside the word does not matter, only the word index.
  // verilator lint_off UNUSEDSIGNAL
  logic [        POS_W-1:0] start_position;
  logic [        POS_W-1:0] complete_position;
  // verilator lint_on UNUSEDSIGNAL
  logic                     start_event;
  logic                     complete_event;

  assign frame       = word_i.frame_index;
  assign word_locked = word_i.valid && word_i.mf_locked;

  // Lock gained in mid-block. The block has no start word in lock, so it gets a record that
  // is never whole. Without it the deframer would flag its words with the flags of an older
  // block that had the same tag. In the line frame the first word of frame f > 0 lies in
  // block f div 2. Frame 0 starts a new block, and its words ahead of the start word hold
  // overhead only.
  logic [BLOCK_W-1:0] partial_block;

  if (LINE_FRAME) begin : g_line_frame
    always_comb begin
      frame_has_start = frame == '0 || frame[0];
      frame_has_complete = frame[0] || frame == FRAME_INDEX_W'(LAST_FRAME);
      start_sigma = (frame == '0) ? 8'd0 : 8'd255 - frame;
      start_block = (frame == '0) ? '0 : BLOCK_W'((frame + FRAME_INDEX_W'(32'd1)) >> 1);
      complete_sigma = (frame == FRAME_INDEX_W'(LAST_FRAME)) ? 8'd255 : 8'd254 - frame;
      complete_block     = (frame == FRAME_INDEX_W'(LAST_FRAME)) ? BLOCK_W'(LAST_BLOCK)
          : BLOCK_W'(frame >> 1);
      partial_block = BLOCK_W'(frame >> 1);
    end
  end else begin : g_block_frame
    always_comb begin
      frame_has_start    = 1'b1;
      frame_has_complete = 1'b1;
      start_sigma        = '0;
      start_block        = frame;
      complete_sigma     = SIGMA_W'(LAST_ROW);
      complete_block     = frame;
      partial_block      = frame;
    end
  end

  always_comb begin
    start_position = POS_W'(slot_bit_place(CFG, 32'(start_sigma), 0));
    complete_position = POS_W'(slot_bit_place(CFG, 32'(complete_sigma), LAST_ROW));
    start_event        = word_locked && frame_has_start
        && word_i.word_index == start_position[POS_W-1:WORD_BIT_W];
    complete_event     = word_locked && frame_has_complete
        && word_i.word_index == complete_position[POS_W-1:WORD_BIT_W];
  end

  tag_t start_tag;
  tag_t complete_tag;
  assign start_tag    = tag_t'(start_block);
  assign complete_tag = tag_t'(complete_block);

  logic partial_event;
  tag_t partial_tag;

  assign partial_tag = tag_t'(partial_block);

  // Frame bases
  logic [FRAME_BASES-1:0][WIN_ADDR_W-1:0] frame_base_q;
  logic [ WIN_ADDR_W-1:0]                 word_base;

  always_comb begin
    if (word_i.addr >= WIN_ADDR_W'(word_i.word_index)) begin
      word_base = word_i.addr - WIN_ADDR_W'(word_i.word_index);
    end else begin
      word_base = word_i.addr + WIN_ADDR_W'(WIN_WORDS) - WIN_ADDR_W'(word_i.word_index);
    end
  end

  always_ff @(posedge clk) begin
    if (word_locked) begin
      frame_base_q[frame[BASE_W-1:0]] <= word_base;
    end
  end

  assign frame_base_o = frame_base_q;

  // Block records
  logic      [TAGS-1:0]                    valid_q;
  logic      [TAGS-1:0][      BLOCK_W-1:0] block_q;
  logic      [TAGS-1:0]                    lock_ok_q;
  logic      [TAGS-1:0]                    staircase_q;
  logic      [TAGS-1:0]                    chain_q;
  logic      [TAGS-1:0]                    complete_q;
  logic      [TAGS-1:0]                    loaded_q;
  logic      [TAGS-1:0]                    protected_q;
  logic      [TAGS-1:0]                    frozen_q;
  logic      [TAGS-1:0]                    departed_q;
  logic      [TAGS-1:0]                    flags_done_q;
  logic      [TAGS-1:0]                    flags_pending_q;
  cycle_t    [TAGS-1:0]                    first_cycle_q;
  cycle_t    [TAGS-1:0]                    complete_cycle_q;
  cycle_t    [TAGS-1:0]                    depart_cycle_q;
  logic      [TAGS-1:0][FRAME_INDEX_W-1:0] frame_q;
  logic      [TAGS-1:0][      SIGMA_W-1:0] sigma_q;

  // Mode of the previous locked word marks a chain start
  fec_mode_e                               last_mode_q;
  logic                                    last_locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mode_q   <= MODE_STAIRCASE;
      last_locked_q <= 1'b0;
    end else if (word_i.valid) begin
      last_mode_q   <= word_i.mode;
      last_locked_q <= word_i.mf_locked;
    end
  end

  assign partial_event = word_locked && !last_locked_q && frame != '0 && !start_event;

  // Predecessor of the completing block
  tag_t previous_tag;
  logic previous_ok;
  logic complete_protected;

  assign previous_tag = complete_tag - tag_t'(32'd1);
  assign previous_ok = valid_q[previous_tag] && block_q[previous_tag] == complete_block - BLOCK_W'(32'd1)
      && complete_q[previous_tag] && lock_ok_q[previous_tag] && staircase_q[previous_tag];
  assign complete_protected = valid_q[complete_tag] && block_q[complete_tag] == complete_block
      && lock_ok_q[complete_tag] && staircase_q[complete_tag]
      && (chain_q[complete_tag] || previous_ok);

  // Freezing at the period start, one cycle after the start word
  logic period_pending_q;
  cycle_t period_cycle_q;
  tag_t newest_tag_q;
  logic [TAGS-1:0] freeze_now;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      logic [CYCLE_W-1:0] slack;
      logic [BLOCK_W-1:0] age;
      slack = first_cycle_q[tag] + cycle_t'(latency_i) - period_cycle_q - cycle_t'(T_SCHED);
      age = block_q[newest_tag_q] - block_q[tag];
      freeze_now[tag] = period_pending_q && valid_q[tag] && !frozen_q[tag]
          && (departed_q[tag] || slack[CYCLE_W-1] || age >= BLOCK_W'(32'd5));
    end
  end

  // Departures, FLAGS_LEAD cycles early so the flags are out in time
  logic [TAGS-1:0] depart_now;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      depart_now[tag] = valid_q[tag] && !departed_q[tag] && cycle_q == depart_cycle_q[tag];
    end
  end

  // Blocks still open at the period start where they are at d = 3
  logic [TAGS-1:0] fourth_open;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      logic [BLOCK_W-1:0] age;
      age = block_q[newest_tag_q] - block_q[tag];
      fourth_open[tag] = period_pending_q && valid_q[tag] && age == BLOCK_W'(32'd4)
          && !frozen_q[tag] && !freeze_now[tag] && !depart_now[tag];
    end
  end

  // Live periods. The bits of a tag are cleared a cycle after its new record or a flush, from
  // registers, to keep them off the paths from the word. The clear wins over a set in that
  // cycle, which can only be for the block that had the tag before.
  logic [TAGS-1:0] live_first_q;
  logic [TAGS-1:0] live_fourth_q;
  logic [TAGS-1:0] live_clear;
  logic            partial_pending_q;
  tag_t            partial_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_pending_q <= 1'b0;
    end else begin
      partial_pending_q <= partial_event;
    end
  end

  always_ff @(posedge clk) begin
    partial_tag_q <= partial_tag;
  end

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      live_clear[tag] = (flush_o && !frozen_q[tag])
          || (period_pending_q && newest_tag_q == tag_t'(tag))
          || (partial_pending_q && partial_tag_q == tag_t'(tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_first_q  <= '0;
      live_fourth_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (live_clear[tag]) begin
          live_first_q[tag]  <= 1'b0;
          live_fourth_q[tag] <= 1'b0;
        end else begin
          if (newest_live_i && newest_live_tag_i == tag_t'(tag)) live_first_q[tag] <= 1'b1;
          if (fourth_open[tag]) live_fourth_q[tag] <= 1'b1;
        end
      end
    end
  end

  // Stops seen since the first word. The mark stops growing once the flags are taken for the
  // departure, and a new record clears it in its first cycle, which has an arrival.
  logic [TAGS-1:0] stop_seen_q;
  logic [TAGS-1:0] stop_mark;
  logic [TAGS-1:0] flags_stopped_q;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      stop_mark[tag] = stop_seen_q[tag] || (line_stopped && !departed_q[tag]);
    end
  end

  // Slots
  slot_t [   TAGS-1:0]              tag_slot_q;
  logic  [   TAGS-1:0]              tag_mapped_q;
  logic  [   TAGS-1:0][BLOCK_W-1:0] mapped_block_q;
  slot_t [  SLOTS-1:0]              slot_tag_q;
  logic  [  SLOTS-1:0]              slot_used_q;
  slot_t                            alloc_slot_q;
  slot_t                            arriving_slot_q;

  tag_t                             col_tag;
  logic  [BLOCK_W-1:0]              col_block;
  logic                             col_mapped;
  logic                             alloc;
  tag_t                             alloc_tag;
  logic  [BLOCK_W-1:0]              alloc_block;
  logic                             evict;
  tag_t                             evict_tag;

  // A mapping made before a flush is never reused, because its slot holds old syndromes
  logic  [   TAGS-1:0]              stale_q;

  // A block that completes in the last words before a flush hands over its column load a few
  // cycles after the flush, which has already made the block's own mapping stale. That load
  // is dropped. Its set never follows, and a slot mapped from it would look fresh when the
  // same tag and block number come back after a relock at the same MFAS.
  logic                             col_valid;

  assign col_valid = col_load_i.valid && !stale_q[col_load_i.block];
  assign col_tag = col_load_i.block + tag_t'(32'd1);
  assign col_block = block_q[col_load_i.block] + BLOCK_W'(32'd1);
  assign col_mapped = tag_mapped_q[col_tag] && !stale_q[col_tag]
      && mapped_block_q[col_tag] == col_block;

  always_comb begin
    alloc       = 1'b0;
    alloc_tag   = start_tag;
    alloc_block = start_block;
    if (start_event) begin
      alloc = !(tag_mapped_q[start_tag] && !stale_q[start_tag]
          && mapped_block_q[start_tag] == start_block);
    end else if (col_valid && !col_mapped) begin
      alloc       = 1'b1;
      alloc_tag   = col_tag;
      alloc_block = col_block;
    end
    // Slot numbers past the last slot never occur. They read as free, so that
    // simulation and netlist agree. A tag that moved to another slot after a flush no
    // longer owns this one.
    evict_tag = (alloc_slot_q < slot_t'(SLOTS)) ? slot_tag_q[alloc_slot_q] : '0;
    evict     = alloc && ((alloc_slot_q < slot_t'(SLOTS)) ? slot_used_q[alloc_slot_q] : 1'b0)
        && tag_mapped_q[evict_tag] && tag_slot_q[evict_tag] == alloc_slot_q;
  end

  assign clear_valid_o = alloc;
  assign clear_slot_o  = alloc_slot_q;
  assign col_valid_o   = col_valid;
  assign col_slot_o    = (alloc && alloc_tag == col_tag) ? alloc_slot_q : tag_slot_q[col_tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_mapped_q    <= '0;
      stale_q         <= '0;
      slot_used_q     <= '0;
      alloc_slot_q    <= '0;
      arriving_slot_q <= '0;
    end else begin
      if (alloc) begin
        if (evict) tag_mapped_q[evict_tag] <= 1'b0;
        tag_mapped_q[alloc_tag]   <= 1'b1;
        stale_q[alloc_tag]        <= 1'b0;
        slot_used_q[alloc_slot_q] <= 1'b1;
        alloc_slot_q              <= slot_next(alloc_slot_q);
      end
      if (start_event) begin
        arriving_slot_q <= alloc ? alloc_slot_q : tag_slot_q[start_tag];
      end
      if (word_i.flush) begin
        stale_q <= '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tag_slot_q[alloc_tag]     <= alloc_slot_q;
      mapped_block_q[alloc_tag] <= alloc_block;
      slot_tag_q[alloc_slot_q]  <= alloc_tag;
    end
  end

  assign tag_slot_o      = tag_slot_q;
  assign tag_mapped_o    = tag_mapped_q;
  assign arriving_slot_o = arriving_slot_q;

  // A record replaced before its flags were sent. After a flush the block numbers can start
  // again, so a new block can take the tag of a block whose words are still in the window.
  // That block is not protected, so it is sent as an orphan with no rows.
  logic overwrite;
  tag_t overwrite_tag;
  logic orphan_q;
  tag_t orphan_tag_q;
  logic orphan_now;

  assign overwrite = (start_event && valid_q[start_tag] && !flags_done_q[start_tag])
      || (partial_event && valid_q[partial_tag] && !flags_done_q[partial_tag]);
  assign overwrite_tag = start_event ? start_tag : partial_tag;

  // Words from before the last flush. Their blocks can have the tags of the blocks recorded
  // since, and the deframer keeps one set of row flags per tag, so new flags would land on
  // old words. The flags of an unprotected block recorded since the flush therefore wait,
  // unless the block departs, until the last old word has left: L cycles after the flush, or
  // once 2,560 words have arrived since. Blocks recorded then are never protected in time
  // to need their rows read before an eviction, and their flags carry no rows.
  logic                  old_words_q;
  cycle_t                old_until_q;
  logic   [WIN_ADDR_W:0] old_count_q;
  logic   [    TAGS-1:0] held_q;
  logic   [    TAGS-1:0] hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_words_q <= 1'b0;
      old_until_q <= '0;
      old_count_q <= '0;
    end else if (word_i.flush) begin
      old_words_q <= 1'b1;
      old_until_q <= cycle_q + cycle_t'(latency_i);
      old_count_q <= '0;
    end else if (old_words_q) begin
      if (cycle_q == old_until_q || old_count_q == (WIN_ADDR_W + 1)'(WIN_WORDS)) begin
        old_words_q <= 1'b0;
      end
      if (word_i.valid) begin
        old_count_q <= old_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (!old_words_q && !word_i.flush) begin
      held_q <= '0;
    end else begin
      if (partial_event) begin
        held_q[partial_tag] <= 1'b1;
      end
      if (start_event) begin
        held_q[start_tag] <= 1'b1;
      end
    end
  end

  assign hold = held_q & ~protected_q & ~departed_q & ~depart_now;

  // Flag requests: an evicted block goes first, because its slot is cleared in this cycle
  logic            flag_now;
  tag_t            flag_tag;
  logic [TAGS-1:0] pending_all;

  assign pending_all = flags_pending_q | ((freeze_now | depart_now) & ~flags_done_q);

  // A block waits while the block before it is pending, because its protection depends on
  // whether that block settled. A held block is never the one before a block from ahead of
  // the flush, even where the numbers follow.
  logic [TAGS-1:0] pending_first;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      tag_t previous;
      previous = tag_t'(tag) - tag_t'(32'd1);
      pending_first[tag] = flags_pending_q[tag] && !(flags_pending_q[previous] && valid_q[previous]
          && block_q[previous] == block_q[tag] - BLOCK_W'(32'd1)
          && !(held_q[previous] && !held_q[tag]));
    end
  end

  // Revokes: flags sent before a stop that came ahead of the departure. They go ahead of
  // the pending blocks, because the next block reads whether this one settled.
  logic [TAGS-1:0] revoke_q;
  logic            revoke_now;

  always_comb begin
    flag_now   = 1'b0;
    flag_tag   = '0;
    orphan_now = 1'b0;
    revoke_now = 1'b0;
    if (evict && !flags_done_q[evict_tag] && valid_q[evict_tag] && !hold[evict_tag]) begin
      flag_now = 1'b1;
      flag_tag = evict_tag;
    end else if (!evict && orphan_q) begin
      flag_now   = 1'b1;
      flag_tag   = orphan_tag_q;
      orphan_now = 1'b1;
    end else if (!evict && revoke_q != '0) begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (revoke_q[tag] && !flag_now) begin
          flag_now   = 1'b1;
          flag_tag   = tag_t'(tag);
          revoke_now = 1'b1;
        end
      end
    end else if (!evict) begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (pending_first[tag] && !hold[tag] && !flag_now) begin
          flag_now = 1'b1;
          flag_tag = tag_t'(tag);
        end
      end
    end
  end

  assign flag_valid_o = flag_now;
  assign flag_tag_o = flag_tag;
  assign flag_slot_o = tag_slot_q[flag_tag];
  assign flag_mapped_o = !orphan_now && tag_mapped_q[flag_tag]
      && mapped_block_q[flag_tag] == block_q[flag_tag];
  assign flag_decoded_o = !orphan_now && protected_q[flag_tag];
  assign flag_block_o = block_q[flag_tag];
  assign flag_chain_o = !orphan_now && chain_q[flag_tag];
  assign flag_stopped_o = !orphan_now && stop_mark[flag_tag];
  assign flag_full_o = !orphan_now && live_first_q[flag_tag] && live_fourth_q[flag_tag];
  assign flag_revoke_o = revoke_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q     <= 1'b0;
      orphan_tag_q <= '0;
    end else if (overwrite) begin
      orphan_q     <= 1'b1;
      orphan_tag_q <= overwrite_tag;
    end else if (orphan_now) begin
      orphan_q <= 1'b0;
    end
  end

  // Stop marks and revokes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_seen_q     <= '0;
      flags_stopped_q <= '0;
      revoke_q        <= '0;
    end else begin
      stop_seen_q <= stop_mark;
      // Only a stop that came after early flags revokes them
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (depart_now[tag] && flags_done_q[tag] && stop_mark[tag] && !flags_stopped_q[tag]) begin
          revoke_q[tag] <= 1'b1;
        end
      end
      if (flag_now && !orphan_now) begin
        flags_stopped_q[flag_tag] <= stop_mark[flag_tag];
      end
      if (revoke_now) begin
        revoke_q[flag_tag] <= 1'b0;
      end
      if (start_event) begin
        stop_seen_q[start_tag] <= 1'b0;
      end
      if (partial_event) begin
        stop_seen_q[partial_tag] <= 1'b0;
      end
    end
  end

  // Record updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q          <= '0;
      lock_ok_q        <= '0;
      complete_q       <= '0;
      loaded_q         <= '0;
      protected_q      <= '0;
      frozen_q         <= '0;
      departed_q       <= '0;
      flags_done_q     <= '0;
      flags_pending_q  <= '0;
      period_pending_q <= 1'b0;
      period_start_o   <= 1'b0;
      flush_o          <= 1'b0;
    end else begin
      period_start_o <= period_pending_q;
      period_pending_q <= start_event;
      flush_o <= word_i.flush;

      // freezing and departures
      // a block also freezes when its flags are taken for its departure
      frozen_q <= frozen_q | freeze_now | depart_now;
      departed_q <= departed_q | depart_now;
      flags_pending_q <= pending_all;
      if (flag_now && !orphan_now) begin
        flags_done_q[flag_tag]    <= 1'b1;
        flags_pending_q[flag_tag] <= 1'b0;
      end

      // lock lost, or mode not known, while a block arrives
      if (word_i.valid && (!word_i.mf_locked || word_i.mode_unknown)) begin
        lock_ok_q <= lock_ok_q & complete_q;
      end

      if (complete_i.valid) begin
        loaded_q[complete_i.block] <= 1'b1;
      end

      // a block whose flags were already taken for its departure stays unprotected
      if (complete_event && valid_q[complete_tag] && block_q[complete_tag] == complete_block) begin
        complete_q[complete_tag] <= 1'b1;
        protected_q[complete_tag] <= complete_protected && !departed_q[complete_tag]
            && !depart_now[complete_tag];
      end

      if (partial_event) begin
        valid_q[partial_tag]         <= 1'b1;
        lock_ok_q[partial_tag]       <= 1'b0;
        complete_q[partial_tag]      <= 1'b0;
        loaded_q[partial_tag]        <= 1'b0;
        protected_q[partial_tag]     <= 1'b0;
        frozen_q[partial_tag]        <= 1'b0;
        departed_q[partial_tag]      <= 1'b0;
        flags_done_q[partial_tag]    <= 1'b0;
        flags_pending_q[partial_tag] <= 1'b0;
      end

      if (start_event) begin
        valid_q[start_tag]         <= 1'b1;
        lock_ok_q[start_tag]       <= !word_i.mode_unknown;
        complete_q[start_tag]      <= 1'b0;
        loaded_q[start_tag]        <= 1'b0;
        protected_q[start_tag]     <= 1'b0;
        frozen_q[start_tag]        <= 1'b0;
        departed_q[start_tag]      <= 1'b0;
        flags_done_q[start_tag]    <= 1'b0;
        flags_pending_q[start_tag] <= 1'b0;
      end

      // a flush leaves only the frozen blocks protected
      if (word_i.flush) begin
        lock_ok_q   <= '0;
        protected_q <= protected_q & (frozen_q | freeze_now | depart_now);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (complete_event && valid_q[complete_tag] && block_q[complete_tag] == complete_block) begin
      complete_cycle_q[complete_tag] <= cycle_q;
    end
    if (partial_event) begin
      block_q[partial_tag]        <= partial_block;
      staircase_q[partial_tag]    <= 1'b0;
      chain_q[partial_tag]        <= 1'b0;
      first_cycle_q[partial_tag]  <= cycle_q;
      depart_cycle_q[partial_tag] <= cycle_q + cycle_t'(latency_i) - cycle_t'(FLAGS_LEAD);
      frame_q[partial_tag]        <= frame;
      sigma_q[partial_tag]        <= start_sigma;
    end
    if (start_event) begin
      block_q[start_tag] <= start_block;
      staircase_q[start_tag] <= word_i.mode == MODE_STAIRCASE;
      chain_q[start_tag]        <= word_i.mode == MODE_STAIRCASE && last_locked_q
          && last_mode_q == MODE_RS;
      first_cycle_q[start_tag] <= cycle_q;
      depart_cycle_q[start_tag] <= cycle_q + cycle_t'(latency_i) - cycle_t'(FLAGS_LEAD);
      frame_q[start_tag] <= frame;
      sigma_q[start_tag] <= start_sigma;
      period_cycle_q <= cycle_q;
      newest_tag_q <= start_tag;
    end
  end

  assign period_cycle_o  = period_cycle_q;
  assign newest_tag_o    = newest_tag_q;
  assign rec_valid_o     = valid_q;
  assign rec_block_o     = block_q;
  assign rec_protected_o = protected_q;

  // Protected so far, for a block still arriving
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      tag_t previous;
      previous = tag_t'(tag) - tag_t'(32'd1);
      rec_sound_o[tag] = valid_q[tag] && lock_ok_q[tag] && staircase_q[tag] && (chain_q[tag]
          || (valid_q[previous] && block_q[previous] == block_q[tag] - BLOCK_W'(32'd1)
          && complete_q[previous] && lock_ok_q[previous] && staircase_q[previous]));
    end
  end
  assign rec_chain_o          = chain_q;
  assign rec_frozen_o         = frozen_q;
  assign rec_complete_o       = complete_q;
  assign rec_complete_cycle_o = complete_cycle_q;
  assign rec_loaded_o         = loaded_q;
  assign rec_frame_o          = frame_q;
  assign rec_sigma_o          = sigma_q;

`ifndef SYNTHESIS
  // A word that straddles two frame rows can hold the last parity of one block and the start
  // of the next
  start_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_event && complete_event |-> start_block == complete_block + BLOCK_W'(32'd1));

  // A column load and a block start in one cycle are for the same set
  one_allocation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_event && col_valid && !col_mapped |-> col_tag == start_tag);

  partial_lock_a :
  assert property (@(posedge clk) disable iff (!rst_n) partial_event |-> word_i.word_index == '0);

  flags_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flags_pending_q != '0 |-> pending_first != '0);

  flags_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_now && !orphan_now && !revoke_now |-> !flags_done_q[flag_tag]);

  // Overwrites come at block starts, far apart
  one_orphan_a :
  assert property (@(posedge clk) disable iff (!rst_n) overwrite |-> !orphan_q || orphan_now);

  // Quiet cycles in a row, counted without a limit
  int unsigned assert_quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_quiet_q <= 0;
    end else if (word_i.valid) begin
      assert_quiet_q <= 0;
    end else begin
      assert_quiet_q <= assert_quiet_q + 1;
    end
  end

  line_stop_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_stopped == (!word_i.valid && assert_quiet_q + 1 >= T_STOP));

  // Departures are a period apart, and a revoke waits at most behind an eviction and an
  // orphan
  one_revoke_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(revoke_q));

  revoke_after_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      depart_now != '0 && (depart_now & flags_done_q & stop_mark & ~flags_stopped_q) != '0
      |=> revoke_q != '0);

  // A block whose flags are taken while the line is stopped is marked
  stopped_marked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_now && !orphan_now && line_stopped |-> flag_stopped_o);

  period_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) period_start_o |=> !period_start_o);

  // The flags of a block recorded since the last flush leave at its departure or after every
  // word from before the flush has left the window. A protected block gets there by itself.
  // The check starts at the first flush, because a reset leaves no old words.
  logic                   assert_flushed_q;
  int unsigned            assert_cycles_q;
  int unsigned            assert_words_q;
  logic        [TAGS-1:0] assert_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_flushed_q <= 1'b0;
      assert_cycles_q  <= 0;
      assert_words_q   <= 0;
      assert_new_q     <= '0;
    end else if (word_i.flush) begin
      assert_flushed_q <= 1'b1;
      assert_cycles_q  <= 0;
      assert_words_q   <= 0;
      assert_new_q     <= '0;
    end else begin
      assert_cycles_q <= assert_cycles_q + 1;
      assert_words_q  <= assert_words_q + 32'(word_i.valid);
      if (partial_event) assert_new_q[partial_tag] <= 1'b1;
      if (start_event) assert_new_q[start_tag] <= 1'b1;
    end
  end

  old_words_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      assert_flushed_q && flag_now && !orphan_now && !revoke_now && assert_new_q[flag_tag]
      && !departed_q[flag_tag] && !depart_now[flag_tag]
      |-> assert_cycles_q > 32'(latency_i) || assert_words_q >= WIN_WORDS);

  // Period starts that each record has seen since its own, whether it was still open at the
  // fourth after that (where it is at d = 3), and whether its set was found live at d = 0. A
  // sequence that is cut off by the next period start can still report in the cycle after it.
  int unsigned            assert_starts_q[TAGS];
  logic        [TAGS-1:0] assert_open_q;
  logic        [TAGS-1:0] assert_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned tag = 0; tag < TAGS; tag++) assert_starts_q[tag] <= 0;
      assert_open_q  <= '0;
      assert_first_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (period_pending_q && valid_q[tag] && assert_starts_q[tag] < 8) begin
          assert_starts_q[tag] <= assert_starts_q[tag] + 1;
          if (assert_starts_q[tag] == 4) begin
            assert_open_q[tag] <= !frozen_q[tag] && !freeze_now[tag] && !depart_now[tag];
          end
        end
      end
      if (newest_live_i) assert_first_q[newest_live_tag_i] <= 1'b1;
      if (start_event) begin
        assert_starts_q[start_tag] <= 0;
        assert_open_q[start_tag]   <= 1'b0;
        assert_first_q[start_tag]  <= 1'b0;
      end
      if (partial_event) begin
        assert_starts_q[partial_tag] <= 1;
        assert_open_q[partial_tag]   <= 1'b0;
        assert_first_q[partial_tag]  <= 1'b0;
      end
    end
  end

  live_at_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      newest_live_i |-> valid_q[newest_live_tag_i] && (assert_starts_q[newest_live_tag_i] == 2
      || (assert_starts_q[newest_live_tag_i] == 3 && period_start_o)));

  // A block whose flags carry four live periods was found live at d = 0 and was not frozen
  // at the start of its period at d = 3
  four_periods_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_now && flag_full_o |-> assert_first_q[flag_tag] && assert_open_q[flag_tag]
      && assert_starts_q[flag_tag] >= 5);

  // A new record starts with neither bit
  live_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_start_o |-> !live_first_q[newest_tag_q] && !live_fourth_q[newest_tag_q]);

  // A mapped tag owns its slot, so an eviction never unmaps a newer block
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_owner
    slot_owner_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_mapped_q[tag] |-> slot_tag_q[tag_slot_q[tag]] == tag_t'(tag));
  end
`endif

endmodule
