// Lane aligner for one physical lane of the four-lane receive line. Out of frame we look
// for the four lane mark images at all 128 bit offsets of the last two valid lane words and
// confirm a candidate one lane frame later, which gives the logical lane and the position.
// In frame we check the lane's own mark once a lane frame with a tolerance of 3 bit errors,
// with the OOF and LOF hysteresis of the receive aligner, and deliver every valid lane word
// shifted to start at a mark, tagged with its position in the lane frame. When the receive
// aligner finds that the frames do not decode, we leave at our next mark as after a fifth
// bad one and resume the search just after it.
module dsn_rx_lane_align
  import dsn_fec_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The lane aligner has no build-time options
    parameter dsn_cfg_t CFG = DSN_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type lane_word_t = dsn_fec_pkg::lane_word_t,
    parameter type lane_status_t = dsn_fec_pkg::lane_status_t
) (
    input  logic                           clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                           valid_i,
    input  logic         [LANE_WORD_W-1:0] data_i,
    // Leave the held position at its next mark
    input  logic                           leave_i,
    output lane_word_t                     word_o,
    output lane_status_t                   status_o
);

  localparam int unsigned OFFSETS = LANE_WORD_W;
  localparam int unsigned OFFSET_W = $clog2(OFFSETS);
  localparam int unsigned MARKS = FRAME_ROWS;
  localparam int unsigned MARK_W = $clog2(MARKS);
  localparam int unsigned LAST_WORD = LANE_FRAME_WORDS - 1;
  localparam int unsigned MARK_TOLERANCE = 3;
  localparam int unsigned OOF_BAD_MARKS = 5;
  localparam int unsigned LOF_WORDS = 16 * LANE_FRAME_WORDS;
  localparam int unsigned LOF_CLEAR_FRAMES = 16;
  localparam int unsigned LOF_COUNT_W = $clog2(LOF_WORDS + 1);
  localparam int unsigned MARK_ERR_W = $clog2(FAS_BITS + 1);
  localparam int unsigned MFAS_LSB = 8 * OH_MFAS_BYTE;

  typedef logic [LANE_POS_W-1:0] position_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [MARK_W-1:0] mark_t;

  function automatic position_t next_position(position_t position);
    return (position == position_t'(LAST_WORD)) ? '0 : position + 1'b1;
  endfunction

  typedef position_t [MARKS-1:0] position_table_t;
  typedef logic [MARKS-1:0][LANE_ID_W-1:0] lane_table_t;

  function automatic position_table_t build_positions();
    position_table_t table_out;
    for (int unsigned m = 0; m < MARKS; m++) begin
      table_out[m] = row_mark_position(m);
    end
    return table_out;
  endfunction

  function automatic lane_table_t build_lanes();
    lane_table_t table_out;
    for (int unsigned m = 0; m < MARKS; m++) begin
      table_out[m] = row_lane(m);
    end
    return table_out;
  endfunction

  // Position of the word that starts with each mark, and the logical lane it names
  localparam position_table_t MARK_POSITION = build_positions();
  localparam lane_table_t MARK_LANE = build_lanes();

  // Input register
  logic                   in_valid;
  logic [LANE_WORD_W-1:0] in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= data_i;
  end

  // Last two valid lane words
  logic                   pair_valid;
  logic [LANE_WORD_W-1:0] newer;
  logic [LANE_WORD_W-1:0] older;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= in_valid;
    end
  end

  // Reset, because it moves to older with the first word and is searched with it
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

  // Mark search. Offset j tests window bits j+1 to j+48, and the lane word at offset j is
  // window bits j+1 to j+128, so its last bit is always in the newer word.
  logic [2*LANE_WORD_W-1:0]              window;
  logic                                  match_valid;
  logic [        MARKS-1:0][OFFSETS-1:0] match;
  logic [2*LANE_WORD_W-2:0]              match_window;

  assign window = {newer, older};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid <= 1'b0;
    end else begin
      match_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned m = 0; m < MARKS; m++) begin
      for (int unsigned j = 0; j < OFFSETS; j++) begin
        match[m][j] <= window[j+1+:FAS_BITS] == LANE_IMAGE[m];
      end
    end
    match_window <= window[2*LANE_WORD_W-1:1];
  end

  // Earliest match of the window, and whether the candidate's mark is at its place. Two
  // images never match at one offset, because they differ.
  logic                                    found_valid;
  logic                                    found;
  offset_t                                 found_offset;
  mark_t                                   found_mark;
  logic                                    candidate_hit;
  logic    [2*LANE_WORD_W-2:0]             found_window;

  logic    [      OFFSETS-1:0]             any_mark;
  logic    [      OFFSETS-1:0][MARK_W-1:0] mark_at;
  offset_t                                 lowest_offset;
  mark_t                                   lowest_mark;

  // Earliest match after the held offset, where the search resumes when we leave
  logic    [      OFFSETS-1:0]             above;
  logic                                    found_above;
  offset_t                                 found_above_offset;
  mark_t                                   found_above_mark;
  offset_t                                 above_offset;
  mark_t                                   above_mark;

  logic                                    candidate_valid;
  offset_t                                 candidate;
  mark_t                                   candidate_mark;

  always_comb begin
    for (int unsigned j = 0; j < OFFSETS; j++) begin
      any_mark[j] = 1'b0;
      mark_at[j]  = '0;
      for (int unsigned m = 0; m < MARKS; m++) begin
        if (match[m][j]) begin
          any_mark[j] = 1'b1;
          mark_at[j]  = mark_t'(m);
        end
      end
    end
    lowest_offset = '0;
    lowest_mark   = '0;
    above_offset  = '0;
    above_mark    = '0;
    for (int j = OFFSETS - 1; j >= 0; j--) begin
      if (any_mark[j]) begin
        lowest_offset = offset_t'(j);
        lowest_mark   = mark_at[j];
      end
      if (any_mark[j] && above[j]) begin
        above_offset = offset_t'(j);
        above_mark   = mark_at[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid <= 1'b0;
    end else begin
      found_valid <= match_valid;
    end
  end

  always_ff @(posedge clk) begin
    found              <= |any_mark;
    found_offset       <= lowest_offset;
    found_mark         <= lowest_mark;
    candidate_hit      <= match[candidate_mark][candidate];
    found_window       <= match_window;
    found_above        <= |(any_mark & above);
    found_above_offset <= above_offset;
    found_above_mark   <= above_mark;
  end

  // Frame state
  logic                        have_position;
  offset_t                     offset;
  mark_t                       mark;
  logic                        in_frame;
  position_t                   candidate_age;
  logic      [            2:0] bad_marks;
  logic      [LOF_COUNT_W-1:0] oof_words;
  logic      [            4:0] good_frames;
  logic                        lof;
  position_t                   last_position;

  position_t                   this_position;
  logic                        confirm;
  logic                        same_position;
  offset_t                     offset_next;
  logic                        mark_check;
  logic                        mark_good;

  // Leave requests wait for the word that starts with the held mark
  logic                        leave_pending;
  logic                        leave;

  always_ff @(posedge clk) begin
    above <= ({OFFSETS{1'b1}} << offset) << 1;
  end

  assign leave = leave_pending && found_valid && in_frame && this_position == MARK_POSITION[mark];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_pending <= 1'b0;
    end else if (!in_frame || leave) begin
      leave_pending <= 1'b0;
    end else if (leave_i) begin
      leave_pending <= 1'b1;
    end
  end

  assign this_position = next_position(last_position);
  assign confirm = found_valid && !in_frame && candidate_valid
      && (candidate_age == position_t'(LAST_WORD)) && candidate_hit;
  assign same_position = have_position && (candidate == offset) && (candidate_mark == mark)
      && (this_position == MARK_POSITION[candidate_mark]);
  assign offset_next = confirm ? candidate : offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_position   <= 1'b0;
      offset          <= '0;
      mark            <= '0;
      in_frame        <= 1'b0;
      candidate_valid <= 1'b0;
      candidate       <= '0;
      candidate_mark  <= '0;
      candidate_age   <= '0;
      bad_marks       <= '0;
      oof_words       <= '0;
      good_frames     <= '0;
      lof             <= 1'b1;
      last_position   <= position_t'(LAST_WORD);
    end else begin
      // Candidate search and confirmation
      if (found_valid && !in_frame) begin
        if (confirm) begin
          candidate_valid <= 1'b0;
          in_frame        <= 1'b1;
          bad_marks       <= '0;
          have_position   <= 1'b1;
          offset          <= candidate;
          mark            <= candidate_mark;
        end else if (candidate_valid && candidate_age != position_t'(LAST_WORD)) begin
          candidate_age <= candidate_age + 1'b1;
        end else begin
          candidate_valid <= found;
          candidate       <= found_offset;
          candidate_mark  <= found_mark;
          candidate_age   <= '0;
        end
      end
      if (in_frame) begin
        candidate_valid <= 1'b0;
      end

      // Position of the word being shifted
      if (found_valid && (have_position || confirm)) begin
        last_position <= confirm ? MARK_POSITION[candidate_mark] : this_position;
      end

      // In-frame check of the lane's own mark
      if (mark_check && in_frame) begin
        if (mark_good) begin
          bad_marks <= '0;
        end else if (bad_marks == 3'(OOF_BAD_MARKS - 1)) begin
          in_frame  <= 1'b0;
          bad_marks <= '0;
        end else begin
          bad_marks <= bad_marks + 1'b1;
        end
      end

      // Leave the held position. A fifth bad mark in the same word is judged later and finds
      // the lane out of frame already.
      if (leave) begin
        in_frame        <= 1'b0;
        bad_marks       <= '0;
        candidate_valid <= found_above;
        candidate       <= found_above_offset;
        candidate_mark  <= found_above_mark;
        candidate_age   <= '0;
      end

      // Loss of frame. The confirming mark is checked too, so sixteen lane frames in frame
      // end at the seventeenth check.
      if (in_frame) begin
        oof_words <= '0;
        if (mark_check && lof) begin
          if (good_frames == 5'(LOF_CLEAR_FRAMES)) begin
            lof         <= 1'b0;
            good_frames <= '0;
          end else begin
            good_frames <= good_frames + 1'b1;
          end
        end
      end else begin
        good_frames <= '0;
        if (found_valid && !lof) begin
          if (oof_words == LOF_COUNT_W'(LOF_WORDS - 1)) begin
            lof       <= 1'b1;
            oof_words <= '0;
          end else begin
            oof_words <= oof_words + 1'b1;
          end
        end
      end
    end
  end

  // Bit alignment and the MFAS copy
  logic                        out_valid;
  logic                        out_checked;
  logic                        out_slip;
  logic                        out_at_mark;
  position_t                   out_position;
  logic      [LANE_WORD_W-1:0] out_data;
  logic      [LANE_WORD_W-1:0] shifted;
  logic      [            7:0] out_mfas;

  assign shifted = LANE_WORD_W'(found_window >> offset_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_checked  <= 1'b0;
      out_slip     <= 1'b0;
      out_at_mark  <= 1'b0;
      out_position <= '0;
    end else begin
      out_valid    <= found_valid && (have_position || confirm);
      out_checked  <= confirm || in_frame;
      out_slip     <= confirm && have_position && !same_position;
      out_at_mark  <= confirm || (this_position == MARK_POSITION[mark]);
      out_position <= confirm ? MARK_POSITION[candidate_mark] : this_position;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= shifted;
    out_mfas <= shifted[MFAS_LSB+:8] ^ LANE_MFAS_KEY[confirm?candidate_mark : mark];
  end

  // Mark errors of the word at the lane's mark position
  logic [MARK_ERR_W-1:0] mark_errors;
  logic                  check_valid;
  logic                  check_good;

  always_comb begin
    mark_errors = '0;
    for (int i = 0; i < FAS_BITS; i++) begin
      mark_errors = mark_errors + MARK_ERR_W'(out_data[i] ^ LANE_IMAGE[mark][i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_good  <= 1'b0;
    end else begin
      check_valid <= out_valid && out_checked && out_at_mark;
      check_good  <= mark_errors <= MARK_ERR_W'(MARK_TOLERANCE);
    end
  end

  assign mark_check = check_valid;
  assign mark_good  = check_good;

  // Outputs
  always_comb begin
    word_o          = '0;
    word_o.valid    = out_valid;
    word_o.data     = out_data;
    word_o.position = out_position;
  end

  always_comb begin
    status_o            = '0;
    status_o.in_frame   = in_frame;
    status_o.lof        = lof;
    status_o.logical    = MARK_LANE[mark];
    status_o.slip       = out_slip && out_valid;
    status_o.mfas_valid = out_valid && out_at_mark;
    status_o.mfas       = out_mfas;
  end

`ifndef SYNTHESIS
  position_t previous_position;
  logic      previous_seen;
  logic      out_confirm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_seen     <= 1'b0;
      previous_position <= '0;
      out_confirm       <= 1'b0;
    end else begin
      out_confirm <= confirm;
      if (out_valid) begin
        previous_seen     <= 1'b1;
        previous_position <= out_position;
      end
    end
  end

  // Positions step by one from word to word, except at a confirmation
  a_position_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && previous_seen && !out_confirm |-> out_position == next_position(
      previous_position
  ));

  a_confirm_same_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_confirm && previous_seen && !out_slip |-> out_position == next_position(
      previous_position
  ));

  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_o.valid |-> 32'(word_o.position) <= LAST_WORD);

  a_confirm_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) confirm |-> !in_frame);

  a_in_frame_has_position :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> have_position);

  a_leave_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave |-> in_frame && have_position && !confirm);

  a_leave_out :
  assert property (@(posedge clk) disable iff (!rst_n) leave |=> !in_frame);

  a_confirm_at_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      confirm |-> candidate_valid && candidate_age == position_t'(LAST_WORD));

  a_mark_word_at_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_o.mfas_valid |-> word_o.valid && word_o.position == MARK_POSITION[mark]);

  a_word_latency :
  assert property (@(posedge clk) disable iff (!rst_n) word_o.valid |-> $past(valid_i, 5));

  a_slip_only_with_position :
  assert property (@(posedge clk) disable iff (!rst_n) status_o.slip |-> $past(have_position));

  // A slip is seen only as the lane comes back into frame, so the reassembly, which drops
  // its lock as soon as a lane leaves frame, never takes a slip while running
  a_slip_at_confirm :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_o.slip |-> status_o.in_frame && !$past(
      in_frame
  ));
`endif

endmodule
