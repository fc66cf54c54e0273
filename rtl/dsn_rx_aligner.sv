// Receive frame aligner. We look for the alignment word at all 512 bit offsets of the
// last two valid line words, confirm a candidate one frame later, and then shift every
// valid line word into a frame-aligned word, descramble it and tag it with its window
// address, frame position, multiframe index and mode. A new frame position or a lost
// multiframe lock sends a flush pulse along with the first word that follows it. We also
// count decode results in frame, and four failed ones in a row, or 1,024 frames with nothing
// decoded, take us out of frame at the next held FAS, with the search resumed just after it (in
// four-lane mode the lane aligners leave instead).
module dsn_rx_aligner
  import dsn_fec_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The aligner has no build-time options
    parameter dsn_cfg_t CFG = DSN_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t
) (
    input  logic                  clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                  line_valid_i,
    input  logic     [WORD_W-1:0] line_data_i,
    input  logic     [       1:0] force_mode_i,
    // Deskew lock lost: out of frame at once and forget the position
    input  logic                  force_oof_i,
    // Four-lane mode in use, steady while out of reset
    input  logic                  four_lane_i,
    // Results of decoded staircase blocks and RS frames
    input  logic                  result_valid_i,
    input  logic                  result_failed_i,
    // A staircase block or a whole RS frame decoded, whether or not it gave a result
    input  logic                  decoded_i,
    // Four failures in a row, or the watchdog, in four-lane mode: the lanes leave their marks
    output logic                  leave_lanes_o,
    output rx_word_t              word_o,
    // word_o.valid two cycles ahead
    output logic                  valid_ahead_o,
    output logic                  in_frame_o,
    output logic                  lof_o,
    output logic                  mf_locked_o,
    output logic                  oof_event_o,
    output logic                  lof_event_o,
    output logic                  mf_lost_event_o,
    output logic                  mode_event_o
);

  localparam int unsigned SHIFT_W = $clog2(WORD_W);
  localparam int unsigned LAST_WORD = FRAME_WORDS - 1;
  localparam int unsigned LAST_MFAS = MF_FRAMES - 1;
  localparam int unsigned FAS_TOLERANCE = 3;
  localparam int unsigned OOF_BAD_FRAMES = 5;
  localparam int unsigned LOF_WORDS = 16 * FRAME_WORDS;
  localparam int unsigned LOF_CLEAR_FRAMES = 16;
  localparam int unsigned MF_MISSES = 5;
  localparam int unsigned LEAVE_FAILURES = 4;
  localparam int unsigned FAILURE_W = $clog2(LEAVE_FAILURES + 1);
  localparam int unsigned WATCH_FRAMES = 1024;
  localparam int unsigned WATCH_W = $clog2(WATCH_FRAMES + 1);
  localparam int unsigned VOTE_W = 8;
  localparam int unsigned MODE_VOTE_BITS = 4;
  localparam int unsigned LOF_COUNT_W = $clog2(LOF_WORDS + 1);
  localparam int unsigned FAS_ERR_W = $clog2(FAS_BITS + 1);
  localparam logic [1:0] FORCE_STAIRCASE = 2'd2;
  localparam logic [1:0] FORCE_RS = 2'd3;

  typedef logic [WORD_INDEX_W-1:0] index_t;
  typedef logic [FRAME_INDEX_W-1:0] mfas_t;

  function automatic index_t next_index(index_t index);
    return (index == index_t'(LAST_WORD)) ? '0 : index + 1'b1;
  endfunction

  function automatic mfas_t next_mfas(mfas_t value);
    return (value >= mfas_t'(LAST_MFAS)) ? '0 : value + 1'b1;
  endfunction

  function automatic logic [SHIFT_W-1:0] lowest_set(logic [WORD_W-1:0] bits);
    logic [SHIFT_W-1:0] index;
    index = '0;
    for (int j = WORD_W - 1; j >= 0; j--) begin
      if (bits[j]) begin
        index = SHIFT_W'(j);
      end
    end
    return index;
  endfunction

  // Input register
  logic              in_valid;
  logic [WORD_W-1:0] in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= line_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= line_data_i;
  end

  // Last two valid words
  logic              pair_valid;
  logic [WORD_W-1:0] newer;
  logic [WORD_W-1:0] older;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= in_valid;
    end
  end

  // Reset, because its value moves to older with the first word after reset and is searched
  // with it. Left unknown, it made the search state unknown in the netlist.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newer <= '0;
    end else if (in_valid) begin
      newer <= in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      older <= newer;
    end
  end

  // Search
  logic [  WORD_W-1:0] match;
  logic                match_valid;
  logic [2*WORD_W-2:0] match_window;

  dsn_rx_align_match u_match (
      .clk(clk),
      .window_i({newer, older}),
      .match_o(match)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid <= 1'b0;
    end else begin
      match_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    match_window <= {newer, older[WORD_W-1:1]};
  end

  // Frame state
  logic                     have_position;
  logic   [    SHIFT_W-1:0] position;
  logic                     in_frame;
  logic                     candidate_valid;
  logic   [    SHIFT_W-1:0] candidate;
  index_t                   candidate_age;
  logic   [            2:0] bad_fas;
  logic   [LOF_COUNT_W-1:0] oof_words;
  logic   [            4:0] good_frames;
  logic                     lof;
  index_t                   last_index;

  logic                     any_match;
  logic   [    SHIFT_W-1:0] lowest_match;
  logic                     confirm;
  logic                     same_position;
  index_t                   this_index;
  logic                     fas_check;
  logic                     fas_good;

  // Offsets after the held position, where the search resumes when we leave it
  logic   [     WORD_W-1:0] above;
  logic   [     WORD_W-1:0] match_above;
  logic                     any_above;
  logic   [    SHIFT_W-1:0] lowest_above;

  always_ff @(posedge clk) begin
    above <= ({WORD_W{1'b1}} << position) << 1;
  end

  assign match_above = match & above;
  assign any_above = |match_above;
  assign lowest_above = lowest_set(match_above);

  // Decode results, taken into flops first
  logic                 result_valid;
  logic                 result_failed;
  logic                 decoded;
  logic [FAILURE_W-1:0] failures;
  logic [  WATCH_W-1:0] watch_frames;
  logic                 watch_due;
  logic                 frame_edge;
  logic                 pass;
  logic                 leave;
  logic                 lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid  <= 1'b0;
      result_failed <= 1'b0;
      decoded       <= 1'b0;
    end else begin
      result_valid  <= result_valid_i;
      result_failed <= result_failed_i;
      decoded       <= decoded_i;
    end
  end

  // We leave at the match of the held FAS, which is the window of word 0
  assign frame_edge = match_valid && in_frame && this_index == '0;
  assign pass = result_valid && !result_failed;
  assign leave = !four_lane_i && frame_edge
      && (failures == FAILURE_W'(LEAVE_FAILURES) || watch_due);

  assign any_match = |match;
  assign lowest_match = lowest_set(match);
  assign this_index = next_index(last_index);
  assign confirm = match_valid && !in_frame && candidate_valid
      && (candidate_age == index_t'(LAST_WORD)) && match[candidate];
  assign same_position = have_position && (candidate == position) && (this_index == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_position   <= 1'b0;
      position        <= '0;
      in_frame        <= 1'b0;
      candidate_valid <= 1'b0;
      candidate       <= '0;
      candidate_age   <= '0;
      bad_fas         <= '0;
      oof_words       <= '0;
      good_frames     <= '0;
      lof             <= 1'b1;
      last_index      <= index_t'(LAST_WORD);
      oof_event_o     <= 1'b0;
      lof_event_o     <= 1'b0;
    end else begin
      oof_event_o <= 1'b0;
      lof_event_o <= 1'b0;

      // Candidate search and confirmation
      if (match_valid && !in_frame) begin
        if (confirm) begin
          candidate_valid <= 1'b0;
          in_frame        <= 1'b1;
          bad_fas         <= '0;
          have_position   <= 1'b1;
          position        <= candidate;
        end else if (candidate_valid && candidate_age != index_t'(LAST_WORD)) begin
          candidate_age <= candidate_age + 1'b1;
        end else begin
          candidate_valid <= any_match;
          candidate       <= lowest_match;
          candidate_age   <= '0;
        end
      end
      if (in_frame) begin
        candidate_valid <= 1'b0;
      end

      // Frame position of the word entering the shifter
      if (match_valid && (have_position || confirm)) begin
        last_index <= (confirm && !same_position) ? '0 : this_index;
      end

      // In-frame check of the alignment word
      if (fas_check && in_frame) begin
        if (fas_good) begin
          bad_fas <= '0;
        end else if (bad_fas == 3'(OOF_BAD_FRAMES - 1)) begin
          in_frame    <= 1'b0;
          bad_fas     <= '0;
          oof_event_o <= 1'b1;
        end else begin
          bad_fas <= bad_fas + 1'b1;
        end
      end

      // Leave a position that does not decode. A fifth bad FAS in the same word 0 is judged
      // three cycles later and finds us out of frame, so it adds no second OOF entry.
      if (leave) begin
        in_frame        <= 1'b0;
        bad_fas         <= '0;
        oof_event_o     <= 1'b1;
        candidate_valid <= any_above;
        candidate       <= lowest_above;
        candidate_age   <= '0;
      end

      // Forced out of frame, so that the next confirmed position flushes
      if (force_oof_i) begin
        have_position   <= 1'b0;
        in_frame        <= 1'b0;
        candidate_valid <= 1'b0;
        bad_fas         <= '0;
        oof_event_o     <= in_frame;
      end

      // Loss of frame. The confirming FAS is checked too, so sixteen frames in frame end at
      // the seventeenth check.
      if (in_frame) begin
        oof_words <= '0;
        if (fas_check && lof) begin
          if (good_frames == 5'(LOF_CLEAR_FRAMES)) begin
            lof <= 1'b0;
            good_frames <= '0;
          end else begin
            good_frames <= good_frames + 1'b1;
          end
        end
      end else begin
        good_frames <= '0;
        if (match_valid && !lof) begin
          if (oof_words == LOF_COUNT_W'(LOF_WORDS - 1)) begin
            lof         <= 1'b1;
            lof_event_o <= 1'b1;
            oof_words   <= '0;
          end else begin
            oof_words <= oof_words + 1'b1;
          end
        end
      end
    end
  end

  // Shift stage inputs
  logic                  s3_valid;
  logic                  s3_flush;
  logic                  s3_checked;
  index_t                s3_index;
  logic   [2*WORD_W-2:0] s3_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid   <= 1'b0;
      s3_flush   <= 1'b0;
      s3_checked <= 1'b0;
      s3_index   <= '0;
    end else begin
      s3_valid   <= match_valid && (have_position || confirm) && !force_oof_i;
      s3_flush   <= confirm && !same_position && !force_oof_i;
      s3_checked <= confirm || in_frame;
      s3_index   <= (confirm && !same_position) ? '0 : this_index;
    end
  end

  always_ff @(posedge clk) begin
    s3_window <= match_window;
  end

  // Shifter
  logic                s4_valid;
  logic                s4_flush;
  logic                s4_checked;
  index_t              s4_index;
  logic                s4_first;
  logic   [WORD_W-1:0] aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid   <= 1'b0;
      s4_flush   <= 1'b0;
      s4_checked <= 1'b0;
      s4_index   <= '0;
      s4_first   <= 1'b0;
    end else begin
      s4_valid   <= s3_valid;
      s4_flush   <= s3_flush;
      s4_checked <= s3_checked;
      s4_index   <= s3_index;
      s4_first   <= s3_index == '0;
    end
  end

  always_ff @(posedge clk) begin
    aligned <= WORD_W'(s3_window >> position);
  end

  // Alignment word errors, judged on the word before descrambling
  logic [FAS_ERR_W-1:0] fas_errors;

  always_comb begin
    fas_errors = '0;
    for (int i = 0; i < FAS_BITS; i++) begin
      fas_errors = fas_errors + FAS_ERR_W'(aligned[i] ^ FAS_VALUE[i]);
    end
  end

  // Descrambler
  logic                s5_valid;
  logic                s5_flush;
  logic                s5_checked;
  index_t              s5_index;
  logic                s5_fas_good;
  logic   [WORD_W-1:0] s5_data;

  dsn_rx_align_descrambler u_descrambler (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(s4_valid),
      .first_i(s4_first),
      .data_i(aligned),
      .data_o(s5_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid    <= 1'b0;
      s5_flush    <= 1'b0;
      s5_checked  <= 1'b0;
      s5_index    <= '0;
      s5_fas_good <= 1'b0;
    end else begin
      s5_valid    <= s4_valid;
      s5_flush    <= s4_flush;
      s5_checked  <= s4_checked;
      s5_index    <= s4_index;
      s5_fas_good <= fas_errors <= FAS_ERR_W'(FAS_TOLERANCE);
    end
  end

  assign fas_check = s5_valid && s5_checked && (s5_index == '0);
  assign fas_good  = s5_fas_good;

  // Multiframe lock and mode vote
  logic                   frame_start;
  mfas_t                  mfas;
  logic                   vote_rs;
  logic                   mf_locked;
  mfas_t                  mf_index;
  logic      [       2:0] mf_misses;
  logic                   last_mfas_valid;
  mfas_t                  last_mfas;
  logic      [VOTE_W-1:0] votes_rs;
  logic      [VOTE_W-1:0] votes_staircase;
  fec_mode_e              mode;
  logic                   mode_known;

  logic                   locked_next;
  mfas_t                  index_next;
  logic                   boundary;
  fec_mode_e              mode_next;
  fec_mode_e              mode_decided;
  logic                   forced;
  logic                   decided;
  logic                   locking;
  logic                   known_next;
  logic                   base_locked;
  logic                   base_last_valid;

  assign frame_start = s5_valid && (s5_index == '0);
  assign mfas = s5_data[8*OH_MFAS_BYTE+:8];
  assign vote_rs = $countones(s5_data[8*OH_MODE_BYTE+:8]) >= MODE_VOTE_BITS;

  // A flush travelling with this word clears the lock state first
  assign base_locked = mf_locked && !s5_flush;
  assign base_last_valid = last_mfas_valid && !s5_flush;

  always_comb begin
    lost        = 1'b0;
    locked_next = base_locked;
    index_next  = mf_index;
    if (frame_start) begin
      if (base_locked) begin
        index_next = next_mfas(mf_index);
        if (mfas != index_next && mf_misses == 3'(MF_MISSES - 1)) begin
          lost        = 1'b1;
          locked_next = 1'b0;
        end
      end else if (s5_checked && base_last_valid && mfas < mfas_t'(MF_FRAMES) && mfas == next_mfas(
              last_mfas
          )) begin
        locked_next = 1'b1;
        index_next  = mfas;
      end
    end
  end

  assign boundary = frame_start && locked_next && (index_next == '0);

  // Nothing is decoded after a flush until the mode is known, because the staircase default
  // would miscorrect an RS stream. A boundary makes it known by a force or by a vote that is
  // not a tie, and a force also does so in the frame that completes the lock.
  assign forced   = force_mode_i == FORCE_STAIRCASE || force_mode_i == FORCE_RS;
  assign decided  = forced || votes_rs != votes_staircase;
  assign locking  = frame_start && !base_locked && locked_next;

  always_comb begin
    known_next = mode_known && !s5_flush && !lost;
    if ((boundary && decided) || (locking && forced)) begin
      known_next = 1'b1;
    end
  end

  always_comb begin
    mode_decided = mode;
    if (force_mode_i == FORCE_STAIRCASE) begin
      mode_decided = MODE_STAIRCASE;
    end else if (force_mode_i == FORCE_RS) begin
      mode_decided = MODE_RS;
    end else if (votes_rs > votes_staircase) begin
      mode_decided = MODE_RS;
    end else if (votes_rs < votes_staircase) begin
      mode_decided = MODE_STAIRCASE;
    end
  end

  always_comb begin
    mode_next = s5_flush ? MODE_STAIRCASE : mode;
    if (lost) begin
      mode_next = MODE_STAIRCASE;
    end else if ((boundary || (locking && forced)) && !s5_flush) begin
      mode_next = mode_decided;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_locked       <= 1'b0;
      mf_index        <= '0;
      mf_misses       <= '0;
      last_mfas_valid <= 1'b0;
      last_mfas       <= '0;
      votes_rs        <= '0;
      votes_staircase <= '0;
      mode            <= MODE_STAIRCASE;
      mode_known      <= 1'b0;
      mf_lost_event_o <= 1'b0;
      mode_event_o    <= 1'b0;
    end else begin
      mf_lost_event_o <= lost;
      mode_event_o    <= s5_valid && (mode_next != mode);
      mode            <= mode_next;
      mode_known      <= known_next;
      mf_locked       <= locked_next;
      mf_index        <= index_next;

      if (s5_flush) begin
        mf_misses       <= '0;
        last_mfas_valid <= 1'b0;
        votes_rs        <= '0;
        votes_staircase <= '0;
      end

      if (frame_start) begin
        if (base_locked && !lost) begin
          mf_misses <= (mfas == index_next) ? '0 : mf_misses + 1'b1;
        end else begin
          mf_misses <= '0;
        end

        if (!locked_next) begin
          last_mfas       <= mfas;
          last_mfas_valid <= s5_checked;
          votes_rs        <= '0;
          votes_staircase <= '0;
        end else if (boundary) begin
          votes_rs        <= VOTE_W'(vote_rs);
          votes_staircase <= VOTE_W'(!vote_rs);
        end else begin
          votes_rs        <= votes_rs + VOTE_W'(vote_rs);
          votes_staircase <= votes_staircase + VOTE_W'(!vote_rs);
        end
      end
    end
  end

  // Failures in a row while in frame. A pass, a flush by a lost lock and every cycle out of
  // frame set the count back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failures <= '0;
    end else if (!in_frame || lost || pass) begin
      failures <= '0;
    end else if (result_valid && failures != FAILURE_W'(LEAVE_FAILURES)) begin
      failures <= failures + 1'b1;
    end
  end

  // Watchdog: held word 0s since the confirming one or the last decoded block or frame. A
  // lost lock keeps the count, because an image can lose the lock at every multiframe and never
  // decode. The count stops at its end, so the lanes are sent away once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_frames <= '0;
      watch_due    <= 1'b0;
    end else if (!in_frame || decoded) begin
      watch_frames <= '0;
      watch_due    <= 1'b0;
    end else if (frame_edge && watch_frames != WATCH_W'(WATCH_FRAMES)) begin
      watch_frames <= watch_frames + 1'b1;
      watch_due    <= watch_frames == WATCH_W'(WATCH_FRAMES - 2);
    end
  end

  // Lanes sent away in four-lane mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_lanes_o <= 1'b0;
    end else begin
      leave_lanes_o <= four_lane_i && ((in_frame && !lost && result_valid && result_failed
          && failures == FAILURE_W'(LEAVE_FAILURES - 1)) || (frame_edge && watch_due
          && failures != FAILURE_W'(LEAVE_FAILURES)));
    end
  end

  // Window address
  logic [WIN_ADDR_W-1:0] addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr <= '0;
    end else if (s5_valid) begin
      addr <= (addr == WIN_ADDR_W'(WIN_WORDS - 1)) ? '0 : addr + 1'b1;
    end
  end

  // Output word
  logic                       out_valid;
  logic                       out_flush;
  logic      [WIN_ADDR_W-1:0] out_addr;
  index_t                     out_index;
  mfas_t                      out_frame;
  logic                       out_locked;
  fec_mode_e                  out_mode;
  logic                       out_mode_unknown;
  logic      [    WORD_W-1:0] out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_flush <= 1'b0;
      out_addr <= '0;
      out_index <= '0;
      out_frame <= '0;
      out_locked <= 1'b0;
      out_mode <= MODE_STAIRCASE;
      out_mode_unknown <= 1'b1;
    end else begin
      out_valid <= s5_valid;
      out_flush <= s5_valid && (s5_flush || lost);
      out_addr <= addr;
      out_index <= s5_index;
      out_frame <= locked_next ? index_next : '0;
      out_locked <= locked_next;
      out_mode <= mode_next;
      out_mode_unknown <= !known_next;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= s5_data;
  end

  always_comb begin
    word_o              = '0;
    word_o.valid        = out_valid;
    word_o.data         = out_data;
    word_o.addr         = out_addr;
    word_o.word_index   = out_index;
    word_o.frame_index  = out_frame;
    word_o.mf_locked    = out_locked;
    word_o.mode         = out_mode;
    word_o.mode_unknown = out_mode_unknown;
    word_o.flush        = out_flush;
  end

  assign in_frame_o    = in_frame;
  assign lof_o         = lof;
  assign mf_locked_o   = mf_locked;

  // The stages after s4 have no stall
  assign valid_ahead_o = s4_valid;

`ifndef SYNTHESIS
  a_flush_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_o.flush |-> word_o.valid);

  index_t previous_index;
  logic   previous_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_seen  <= 1'b0;
      previous_index <= '0;
    end else if (s5_valid) begin
      previous_seen  <= 1'b1;
      previous_index <= s5_index;
    end
  end

  a_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5_valid && previous_seen && !s5_flush |-> s5_index == next_index(
      previous_index
  ));

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> 32'(s4_index) <= LAST_WORD);

  a_forced_out :
  assert property (@(posedge clk) disable iff (!rst_n) force_oof_i |=> !in_frame && !have_position);

  a_confirm_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) confirm |-> !in_frame);

  a_check_in_frame_only :
  assert property (@(posedge clk) disable iff (!rst_n) fas_check && in_frame |-> !confirm);

  a_locked_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) mf_locked |-> 32'(mf_index) <= LAST_MFAS);

  a_known_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) mode_known |-> mf_locked);

  a_mode_steady_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && s5_valid && s5_index != '0 && !s5_flush |-> mode_next == mode);

  a_addr_steps :
  assert property (@(posedge clk) disable iff (!rst_n) s5_valid |-> 32'(addr) < WIN_WORDS);

  a_leave_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> in_frame && have_position);

  a_leave_out :
  assert property (@(posedge clk) disable iff (!rst_n) leave && !force_oof_i |=> !in_frame);

  a_failures_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(failures) <= LEAVE_FAILURES);

  a_no_count_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(in_frame) |-> failures == '0);

  a_watch_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(watch_frames) <= WATCH_FRAMES);

  a_watch_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_due == (32'(watch_frames) == WATCH_FRAMES - 1));

  a_no_watch_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(in_frame) |-> watch_frames == '0);

  // A lost lock alone does not restart the watchdog
  a_watch_kept_on_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost && in_frame && !decoded && !frame_edge |=> !in_frame || watch_frames == $past(
      watch_frames
  ));

  // Every result comes with its decode
  a_result_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> decoded);

  a_watch_restart :
  assert property (@(posedge clk) disable iff (!rst_n) decoded |=> watch_frames == '0);

  a_watch_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_edge && watch_due && !four_lane_i |-> leave);

  a_lanes_leave_four_lane :
  assert property (@(posedge clk) disable iff (!rst_n) leave_lanes_o |-> four_lane_i);

  valid_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_o.valid == $past(valid_ahead_o, 2));
`endif

endmodule
