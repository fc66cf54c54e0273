// Decode sequencer of one period: P passes over the live sets in the order d = 2, 0, 3, 1,
// one pass fewer when set k completes after C_LATE or not at all, one group of 16
// components a cycle. A set is issued only when no update into it is still on its way (its
// token count and queue flags are zero for SETTLE cycles), and each pass starts with a full
// drain and the capture of every component's nonzero flag. Groups with no nonzero component
// are skipped, the G_MAX budget ends the sequence, and issue stops at s + T_ISSUE.
module dsn_sched_issue #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned OUTSTANDING = 8,
    parameter type ctx_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned BLOCK_W = $clog2(dsn_fec_pkg::mf_blocks(CFG)),
    localparam int unsigned G_MAX = dsn_fec_pkg::g_max(CFG),
    localparam int unsigned C_WAIT = dsn_fec_pkg::c_wait(CFG),
    localparam int unsigned C_LATE = dsn_fec_pkg::c_late(CFG),
    localparam int unsigned T_ISSUE = dsn_fec_pkg::t_issue(CFG),
    localparam int unsigned T_SCHED = dsn_fec_pkg::t_sched(CFG),
    localparam int unsigned FLAGS_LEAD = dsn_fec_pkg::f_lead(CFG)
) (
    input logic clk,
    input logic rst_n,
    input dsn_sched_pkg::cycle_t cycle_i,
    // period
    input logic period_start_i,
    input dsn_sched_pkg::cycle_t period_cycle_i,
    input dsn_sched_pkg::tag_t newest_tag_i,
    input logic flush_i,
    input logic [3:0] passes_i,
    input logic [3:0] veto_passes_i,
    // blocks
    input logic [dsn_sched_pkg::TAGS-1:0] rec_valid_i,
    input logic [dsn_sched_pkg::TAGS-1:0][BLOCK_W-1:0] rec_block_i,
    input logic [dsn_sched_pkg::TAGS-1:0] rec_protected_i,
    input logic [dsn_sched_pkg::TAGS-1:0] rec_sound_i,
    input logic [dsn_sched_pkg::TAGS-1:0] rec_chain_i,
    input logic [dsn_sched_pkg::TAGS-1:0] rec_frozen_i,
    input logic [dsn_sched_pkg::TAGS-1:0] rec_complete_i,
    input dsn_sched_pkg::cycle_t [dsn_sched_pkg::TAGS-1:0] rec_complete_cycle_i,
    input logic [dsn_sched_pkg::TAGS-1:0] rec_loaded_i,
    input dsn_sched_pkg::slot_t [dsn_sched_pkg::TAGS-1:0] tag_slot_i,
    input logic [dsn_sched_pkg::TAGS-1:0] tag_mapped_i,
    // store
    input logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] group_nonzero_i,
    input logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] group_active_i,
    input logic [dsn_sched_pkg::SLOTS-1:0] slot_busy_i,
    // results
    input logic own_done_i,
    input dsn_sched_pkg::slot_t own_slot_i,
    input logic route_done_i,
    input dsn_sched_pkg::slot_t route_prev_i,
    input dsn_sched_pkg::slot_t route_next_i,
    input logic route_has_prev_i,
    input logic route_has_next_i,
    input logic flip_done_i,
    // issue
    output ctx_t issue_o,
    output logic capture_o,
    output logic overrun_o,
    output logic active_o,
    output logic idle_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned AGES = 5;
  localparam int unsigned TOKEN_W = 6;
  localparam int unsigned OUT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned BUDGET_W = $clog2(G_MAX + 1);
  localparam int unsigned SETTLE_W = 2;
  localparam int unsigned ORDER_W = 3;
  localparam int unsigned ISSUE_COUNT_W = DEC_TAG_W - LANE_W;
  localparam logic [GROUPS-1:0] FIRST_GROUP = 1;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_SELECT,
    SEQ_WAIT,
    SEQ_ISSUE,
    SEQ_END
  } seq_state_e;

  seq_state_e            state_q;

  // Set descriptors by age: age 0 is the arriving set k+1, age 1 is set k
  logic       [AGES-1:0] present_q;
  logic       [AGES-1:0] live_static_q;
  logic       [AGES-1:0] col_ok_q;
  logic       [AGES-1:0] row_ok_q;
  slot_t      [AGES-1:0] slot_q;
  tag_t       [AGES-1:0] tag_q;
  logic                  newest_live_q;
  logic                  newest_decided_q;
  logic                  newest_slow_q;
  cycle_t                start_cycle_q;
  logic       [     3:0] passes_q;
  logic       [     3:0] veto_passes_q;
  logic       [     3:0] veto_short_q;
  logic       [     3:0] veto_limit;

  logic       [  AGES:0] present_now;
  tag_t       [  AGES:0] tag_now;

  always_comb begin
    for (int unsigned index = 0; index <= AGES; index++) begin
      tag_now[index] = newest_tag_i - tag_t'(index);
      present_now[index] = rec_valid_i[tag_now[index]] && tag_mapped_i[tag_now[index]]
          && rec_block_i[tag_now[index]] == rec_block_i[newest_tag_i] - BLOCK_W'(index);
    end
  end

  // Set k completion, decided from the arrival cycle of its completing word
  logic   newest_complete_in_time;
  logic   newest_ready;
  logic   newest_late;
  cycle_t complete_delay;
  cycle_t period_delay;

  assign complete_delay = rec_complete_cycle_i[tag_q[1]] - start_cycle_q;
  assign period_delay = cycle_i - start_cycle_q;
  assign newest_complete_in_time = rec_complete_i[tag_q[1]]
      && (complete_delay <= cycle_t'(C_WAIT) || complete_delay[CYCLE_W-1]);
  assign newest_ready = newest_complete_in_time && rec_loaded_i[tag_q[1]]
      && rec_protected_i[tag_q[1]];
  assign newest_late = !rec_complete_i[tag_q[1]] && period_delay > cycle_t'(C_WAIT);

  // a live set k that completes after C_LATE costs the period its last pass
  logic newest_after_late;

  assign newest_after_late = !complete_delay[CYCLE_W-1] && complete_delay > cycle_t'(C_LATE);

  // Tokens: groups in flight whose updates may still land in a slot
  logic [SLOTS-1:0][TOKEN_W-1:0] token_q;
  logic [SLOTS-1:0][TOKEN_W-1:0] own_token_q;
  logic [SLOTS-1:0]              token_inc;
  logic [SLOTS-1:0]              own_inc;
  logic [SLOTS-1:0][        1:0] token_dec;
  logic [SLOTS-1:0]              own_dec;
  logic                          has_prev;
  logic                          has_next;

  // Outstanding groups for the result buffers
  logic [OUT_W-1:0]              route_out_q;
  logic [OUT_W-1:0]              flip_out_q;
  logic                          credit;

  assign credit = route_out_q < OUT_W'(OUTSTANDING) && flip_out_q < OUT_W'(OUTSTANDING);

  // Views of the per-age and per-slot state over every value of a three-bit index, zero past
  // the fifth entry, so that no read can pass the end of an array
  localparam int unsigned SPAN = 8;

  logic  [SPAN-1:0]              present_at;
  logic  [SPAN-1:0]              live_static_at;
  logic  [SPAN-1:0]              col_ok_at;
  logic  [SPAN-1:0]              row_ok_at;
  slot_t [SPAN-1:0]              slot_at;
  tag_t  [SPAN-1:0]              tag_at;
  logic  [SPAN-1:0][TOKEN_W-1:0] token_at;
  logic  [SPAN-1:0][TOKEN_W-1:0] own_token_at;
  logic  [SPAN-1:0]              busy_at;
  logic  [SPAN-1:0][ GROUPS-1:0] nonzero_at;
  logic  [SPAN-1:0][ GROUPS-1:0] active_at;

  always_comb begin
    present_at     = '0;
    live_static_at = '0;
    col_ok_at      = '0;
    row_ok_at      = '0;
    slot_at        = '0;
    tag_at         = '0;
    for (int unsigned index = 0; index < AGES; index++) begin
      present_at[index]     = present_q[index];
      live_static_at[index] = live_static_q[index];
      col_ok_at[index]      = col_ok_q[index];
      row_ok_at[index]      = row_ok_q[index];
      slot_at[index]        = slot_q[index];
      tag_at[index]         = tag_q[index];
    end
    token_at     = '0;
    own_token_at = '0;
    busy_at      = '0;
    nonzero_at   = '0;
    active_at    = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      token_at[slot]     = token_q[slot];
      own_token_at[slot] = own_token_q[slot];
      busy_at[slot]      = slot_busy_i[slot];
      nonzero_at[slot]   = group_nonzero_i[slot];
      active_at[slot]    = group_active_i[slot];
    end
  end

  // Sequence position
  logic [         3:0] pass_q;
  logic [ ORDER_W-1:0] order_q;
  logic [         2:0] age;
  logic [SETTLE_W-1:0] settle_q;
  logic [  GROUPS-1:0] mask_q;
  logic [BUDGET_W-1:0] budget_q;
  logic                counted_q;
  logic                restart_q;
  logic                swap_q;

  // Next set in the order, to follow the last group of a set without a gap
  logic [         2:0] next_age;
  logic                next_ready;

  always_comb begin
    case (order_q)
      3'd0: next_age = swap_q ? 3'd4 : 3'd1;
      3'd1: next_age = swap_q ? 3'd1 : 3'd4;
      default: next_age = 3'd2;
    endcase
    // sets next to each other wait for the updates of this one
    next_ready = order_q < ORDER_W'(32'd3) && live_static_at[next_age]
        && (next_age != 3'd1 || (newest_decided_q && newest_live_q))
        && token_at[slot_at[next_age]] == '0 && own_token_at[slot_at[next_age]] == '0
        && !busy_at[slot_at[next_age]] && next_age != age + 3'd1 && next_age + 3'd1 != age;
  end

  // d = 2, 0, 3, 1 as ages. While set k is still arriving in the first pass, set k-3 goes
  // before it. The two share no component and no update target that either reads, so the
  // result is the same, unless the group budget could run out inside the two sets, which the
  // swap rules out.
  always_comb begin
    case (order_q)
      3'd0: age = 3'd3;
      3'd1: age = swap_q ? 3'd4 : 3'd1;
      3'd2: age = swap_q ? 3'd1 : 3'd4;
      default: age = 3'd2;
    endcase
  end

  slot_t set_slot;
  logic  set_live;
  assign set_slot = slot_at[age];
  assign set_live = live_static_at[age] && (age != 3'd1 || newest_live_q);

  // Drain checks
  logic all_drained;
  logic set_drained;

  always_comb begin
    all_drained = slot_busy_i == '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (token_q[slot] != '0 || own_token_q[slot] != '0) all_drained = 1'b0;
    end
    set_drained = token_at[set_slot] == '0 && own_token_at[set_slot] == '0 && !busy_at[set_slot];
  end

  // Early stop: every live set zero at a pass start
  logic any_live_nonzero;

  always_comb begin
    any_live_nonzero = 1'b0;
    for (int unsigned index = 1; index < AGES; index++) begin
      if (live_static_q[index] && (index != 1 || newest_live_q || !newest_decided_q)
          && ((nonzero_at[slot_at[index]] != '0) || (index == 1 && !newest_decided_q))) begin
        any_live_nonzero = 1'b1;
      end
    end
  end

  // Group pick
  logic [GROUP_W-1:0] group_pick;

  always_comb begin
    group_pick = '0;
    for (int unsigned group = GROUPS; group > 0; group--) begin
      if (mask_q[group-1]) group_pick = GROUP_W'(group - 1);
    end
  end

  logic                                             issue_now;
  logic                                             past_issue;

  // Set start. Every nonzero group counts for the budget. When the whole set fits in what is
  // left, it is counted at once and groups whose nonzero components all failed on their
  // present state are skipped, since decoding them again changes nothing. Otherwise every
  // nonzero group is issued and counted in order, so the budget ends exactly where it should.
  slot_t                                            load_slot;
  logic  [  GROUPS-1:0]                             load_nonzero;
  logic  [  GROUPS-1:0]                             load_active;
  logic  [    SPAN-1:0][BUDGET_W-1:0]               slot_count;
  logic  [    SPAN-1:0][         1:0]               slot_fits;
  logic  [    SPAN-1:0][         1:0][BUDGET_W-1:0] slot_budget;
  logic  [BUDGET_W-1:0]                             budget_now;
  logic  [BUDGET_W-1:0]                             load_budget;
  logic  [  BUDGET_W:0]                             room_idle;
  logic  [  BUDGET_W:0]                             room_issue;
  logic                                             budget_step;
  logic                                             load_fits;

  function automatic logic [BUDGET_W-1:0] count_groups(logic [GROUPS-1:0] groups);
    logic [GROUPS-1:0][BUDGET_W-1:0] sum;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      sum[group] = BUDGET_W'(groups[group]);
    end
    for (int unsigned span = 1; span < GROUPS; span = span * 2) begin
      for (int unsigned group = 0; group + span < GROUPS; group = group + 2 * span) begin
        sum[group] = sum[group] + sum[group+span];
      end
    end
    return sum[0];
  endfunction

  // Every slot's nonzero groups are counted, checked against the room left and added to the
  // budget, for a step of zero and of one, before the slot is chosen. The slot select and the
  // issue decision then only pick among the results, which keeps them and the popcount apart
  // on the group-budget path. The room comes from the flops.
  always_comb begin
    slot_count = '0;
    // one bit more, so a budget past G_MAX leaves no room
    room_idle  = (BUDGET_W + 1)'(G_MAX) - {1'b0, budget_q};
    room_issue = room_idle - (BUDGET_W + 1)'(32'd1);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_count[slot] = count_groups(group_nonzero_i[slot]);
    end
    for (int unsigned slot = 0; slot < SPAN; slot++) begin
      slot_fits[slot][0]   = !room_idle[BUDGET_W] && {1'b0, slot_count[slot]} <= room_idle;
      slot_fits[slot][1]   = !room_issue[BUDGET_W] && {1'b0, slot_count[slot]} <= room_issue;
      slot_budget[slot][0] = budget_q + slot_count[slot];
      slot_budget[slot][1] = budget_q + slot_count[slot] + BUDGET_W'(32'd1);
    end
  end

  always_comb begin
    case (state_q)
      SEQ_DRAIN: load_slot = slot_q[3];
      SEQ_ISSUE: load_slot = slot_at[next_age];
      SEQ_IDLE, SEQ_SELECT, SEQ_WAIT, SEQ_END: load_slot = set_slot;
      default: load_slot = set_slot;
    endcase
    load_nonzero = nonzero_at[load_slot];
    load_active = active_at[load_slot];
    budget_step = issue_now && !counted_q;
    budget_now = budget_q + BUDGET_W'(budget_step);
    load_fits = slot_fits[load_slot][budget_step];
    load_budget = slot_budget[load_slot][budget_step];
  end

  // Crossing veto targets of this pass, by age
  assign veto_limit = newest_slow_q ? veto_short_q : veto_passes_q;

  logic [SPAN-1:0] veto_target;

  always_comb begin
    veto_target = '0;
    for (int unsigned index = 0; index < AGES; index++) begin
      veto_target[index] = pass_q < veto_limit && live_static_q[index]
          && (index >= 2 || (index == 1 && pass_q != '0 && newest_live_q));
    end
  end

  logic [ISSUE_COUNT_W-1:0] issue_count_q;
  logic                     abort;
  logic                     start_now;

  assign start_now = (period_start_i || restart_q) && state_q == SEQ_IDLE && !flush_i;

  assign abort = flush_i || (period_start_i && state_q != SEQ_IDLE);

  // Issue stops past s + T_ISSUE, which is T_ISSUE - WORD_DELAY cycles after the period start
  // as the scheduler sees it. The compare is made a cycle ahead on the next cycle's count,
  // so that the subtraction stays off the path from the issue decision to the budget.
  logic   past_issue_q;
  cycle_t next_delay;

  assign next_delay = (start_now ? cycle_i - period_cycle_i : period_delay) + cycle_t'(32'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_issue_q <= 1'b0;
    end else begin
      past_issue_q <= next_delay > cycle_t'(T_ISSUE - WORD_DELAY);
    end
  end

  assign past_issue = past_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= SEQ_IDLE;
      pass_q           <= '0;
      order_q          <= '0;
      settle_q         <= '0;
      mask_q           <= '0;
      budget_q         <= '0;
      counted_q        <= 1'b1;
      restart_q        <= 1'b0;
      swap_q           <= 1'b0;
      newest_live_q    <= 1'b0;
      newest_decided_q <= 1'b0;
      newest_slow_q    <= 1'b0;
      issue_count_q    <= '0;
      overrun_o        <= 1'b0;
      capture_o        <= 1'b0;
      present_q        <= '0;
      live_static_q    <= '0;
      col_ok_q         <= '0;
      row_ok_q         <= '0;
    end else begin
      overrun_o <= 1'b0;
      capture_o <= 1'b0;
      if (issue_now) issue_count_q <= issue_count_q + ISSUE_COUNT_W'(32'd1);

      if (abort) begin
        restart_q <= period_start_i && !flush_i;
        overrun_o <= !flush_i && state_q != SEQ_END;
        state_q   <= SEQ_END;
      end

      if (start_now) begin
        for (int unsigned index = 0; index < AGES; index++) begin
          present_q[index] <= present_now[index];
          // set k may still be arriving, so it counts as protected so far
          live_static_q[index] <= index != 0 && present_now[index]
              && (index == 1 ? rec_sound_i[tag_now[index]] : rec_protected_i[tag_now[index]])
              && !rec_frozen_i[tag_now[index]];
          row_ok_q[index]      <= present_now[index]
              && (index == 1 ? rec_sound_i[tag_now[index]] : rec_protected_i[tag_now[index]])
              && !rec_frozen_i[tag_now[index]];
          col_ok_q[index]      <= present_now[index] && !rec_chain_i[tag_now[index]]
              && present_now[index+1] && rec_protected_i[tag_now[index+1]]
              && !rec_frozen_i[tag_now[index+1]];
        end
        newest_live_q    <= 1'b0;
        newest_decided_q <= 1'b0;
        newest_slow_q    <= 1'b0;
        restart_q        <= 1'b0;
        pass_q           <= '0;
        budget_q         <= '0;
        state_q          <= SEQ_DRAIN;
        settle_q         <= '0;
      end else if (!abort) begin
        case (state_q)
          SEQ_IDLE: ;
          SEQ_DRAIN: begin
            if (all_drained) begin
              settle_q <= settle_q + SETTLE_W'(32'd1);
              if (settle_q == SETTLE_W'(SETTLE - 1)) begin
                // early stop, or capture and start with d = 2 at once
                capture_o <= any_live_nonzero;
                order_q   <= '0;
                swap_q    <= 1'b0;
                mask_q    <= '0;
                counted_q <= 1'b1;
                if (live_static_q[3]) begin
                  mask_q    <= load_fits ? load_active : load_nonzero;
                  counted_q <= load_fits;
                  if (load_fits) budget_q <= load_budget;
                end
                state_q <= any_live_nonzero ? SEQ_ISSUE : SEQ_END;
              end
            end else begin
              settle_q <= '0;
            end
          end
          SEQ_SELECT: begin
            settle_q <= '0;
            if (order_q == ORDER_W'(32'd4)) begin
              if (pass_q + 4'd1 + 4'(newest_slow_q) >= passes_q) begin
                state_q <= SEQ_END;
              end else begin
                pass_q  <= pass_q + 4'd1;
                state_q <= SEQ_DRAIN;
              end
            end else if (age == 3'd1 && !newest_decided_q && live_static_q[1] && !newest_ready
                && !swap_q && order_q == ORDER_W'(32'd1) && live_static_q[4]
                && budget_q <= BUDGET_W'(G_MAX - 2 * GROUPS)) begin
              swap_q <= 1'b1;
            end else if (age == 3'd1 && !newest_decided_q && live_static_q[1]) begin
              if (newest_ready) begin
                newest_live_q    <= 1'b1;
                newest_decided_q <= 1'b1;
                newest_slow_q    <= newest_after_late && passes_q >= 4'd3;
              end else if (newest_late || (rec_complete_i[tag_q[1]]
                  && !(newest_complete_in_time && rec_protected_i[tag_q[1]]))) begin
                newest_decided_q <= 1'b1;
                newest_slow_q    <= (newest_late || newest_after_late) && passes_q >= 4'd3;
              end
            end else if (!set_live) begin
              order_q <= order_q + ORDER_W'(32'd1);
            end else if (set_drained) begin
              mask_q    <= load_fits ? load_active : load_nonzero;
              counted_q <= load_fits;
              if (load_fits) budget_q <= load_budget;
              state_q <= SEQ_ISSUE;
            end else begin
              state_q <= SEQ_WAIT;
            end
          end
          SEQ_WAIT: begin
            if (set_drained) begin
              mask_q    <= load_fits ? load_active : load_nonzero;
              counted_q <= load_fits;
              if (load_fits) budget_q <= load_budget;
              state_q <= SEQ_ISSUE;
            end
          end
          SEQ_ISSUE: begin
            if (mask_q == '0) begin
              order_q <= order_q + ORDER_W'(32'd1);
              state_q <= SEQ_SELECT;
            end else if (!counted_q && budget_q == BUDGET_W'(G_MAX)) begin
              state_q <= SEQ_END;
            end else if (past_issue) begin
              overrun_o <= 1'b1;
              state_q   <= SEQ_END;
            end else if (issue_now) begin
              mask_q[group_pick] <= 1'b0;
              budget_q <= budget_now;
              // last group of the set: on to the next one at once
              if ((mask_q & (mask_q - FIRST_GROUP)) == '0) begin
                order_q <= order_q + ORDER_W'(32'd1);
                if (next_ready) begin
                  mask_q    <= load_fits ? load_active : load_nonzero;
                  counted_q <= load_fits;
                  if (load_fits) budget_q <= load_budget;
                end else begin
                  state_q <= SEQ_SELECT;
                end
              end
            end
          end
          SEQ_END: begin
            if (all_drained) begin
              state_q <= SEQ_IDLE;
            end
          end
          default:  state_q <= SEQ_IDLE;
        endcase
      end
    end
  end

  // Period values. The settings come with the period start, also when a sequence that is
  // still running delays the start of the next one.
  localparam logic [3:0] PASSES_MAX = 4'd8;
  localparam logic [3:0] VETO_MAX = 4'd2;

  logic [3:0] passes_now;

  assign passes_now = (passes_i == '0) ? 4'd1 : (passes_i > PASSES_MAX) ? PASSES_MAX : passes_i;

  // At most two passes and never the last one are vetoed, so that a miscorrection of set k
  // in pass 1 can be undone, also when G_MAX ends the period within its third pass. A period
  // shortened by a late set k keeps its last pass free with the smaller veto count.
  logic [3:0] veto_capped;
  logic [3:0] veto_now;
  logic [3:0] veto_short_now;

  assign veto_capped = (veto_passes_i > VETO_MAX) ? VETO_MAX : veto_passes_i;
  assign veto_now = (veto_capped < passes_now) ? veto_capped : passes_now - 4'd1;
  assign veto_short_now = (passes_now < 4'd3 || veto_now + 4'd1 < passes_now) ? veto_now
      : passes_now - 4'd2;

  always_ff @(posedge clk) begin
    if (period_start_i) begin
      passes_q      <= passes_now;
      veto_passes_q <= veto_now;
      veto_short_q  <= veto_short_now;
    end
  end

  always_ff @(posedge clk) begin
    if (start_now) begin
      start_cycle_q <= period_cycle_i;
      for (int unsigned index = 0; index < AGES; index++) begin
        slot_q[index] <= tag_slot_i[tag_now[index]];
        tag_q[index]  <= tag_now[index];
      end
    end
  end

  assign issue_now = state_q == SEQ_ISSUE && !abort && mask_q != '0
      && (counted_q || budget_q != BUDGET_W'(G_MAX)) && !past_issue && credit;

  // Tokens
  always_comb begin
    token_inc = '0;
    own_inc   = '0;
    token_dec = '0;
    own_dec   = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      own_inc[slot] = issue_now && slot_at[age] == SLOT_W'(slot);
      if (issue_now && ((has_next && slot_at[age-3'd1] == SLOT_W'(slot))
          || (has_prev && slot_at[age+3'd1] == SLOT_W'(slot)))) begin
        token_inc[slot] = 1'b1;
      end
      own_dec[slot] = own_done_i && own_slot_i == SLOT_W'(slot);
      token_dec[slot] = 2'(route_done_i && route_has_prev_i && route_prev_i == SLOT_W'(slot))
          + 2'(route_done_i && route_has_next_i && route_next_i == SLOT_W'(slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q     <= '0;
      own_token_q <= '0;
      route_out_q <= '0;
      flip_out_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        token_q[slot] <= token_q[slot] + TOKEN_W'(token_inc[slot]) - TOKEN_W'(token_dec[slot]);
        own_token_q[slot] <= own_token_q[slot] + TOKEN_W'(own_inc[slot]) - TOKEN_W'(own_dec[slot]);
      end
      route_out_q <= route_out_q + OUT_W'(issue_now) - OUT_W'(route_done_i);
      flip_out_q  <= flip_out_q + OUT_W'(issue_now) - OUT_W'(flip_done_i);
    end
  end

  // Issue context
  assign has_prev = age != 3'(AGES - 1) && present_at[age+3'd1];
  assign has_next = present_at[age-3'd1];

  always_comb begin
    issue_o           = '0;
    issue_o.valid     = issue_now;
    issue_o.slot      = slot_at[age];
    issue_o.prev_slot = slot_at[(age==3'(AGES-1))?age : age+3'd1];
    issue_o.next_slot = slot_at[age-3'd1];
    issue_o.has_prev  = has_prev;
    issue_o.has_next  = has_next;
    issue_o.tag       = tag_at[age];
    issue_o.group     = group_pick;
    issue_o.col_ok    = col_ok_at[age];
    issue_o.row_ok    = row_ok_at[age];
    issue_o.veto_prev = (age != 3'(AGES - 1)) && veto_target[age+3'd1];
    issue_o.veto_next = veto_target[age-3'd1];
    issue_o.dec_tag   = {issue_count_q, LANE_W'(0)};
  end

  assign active_o = state_q != SEQ_IDLE;
  assign idle_o   = state_q == SEQ_IDLE;

`ifndef SYNTHESIS
  // A set is never issued while an update into it may be pending
  issue_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_now |-> token_at[set_slot] == '0 && !busy_at[set_slot]);

  issue_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_now |-> period_delay <= cycle_t'(T_ISSUE - WORD_DELAY));

  issue_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_now |-> set_live && age != 3'd0);

  credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_out_q <= OUT_W'(OUTSTANDING) && flip_out_q <= OUT_W'(OUTSTANDING));

  logic assert_tokens_ok;
  always_comb begin
    assert_tokens_ok = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (TOKEN_W'(token_dec[slot]) > token_q[slot] + TOKEN_W'(token_inc[slot])
          || (own_dec[slot] && own_token_q[slot] == '0)) begin
        assert_tokens_ok = 1'b0;
      end
    end
  end

  no_token_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_tokens_ok);

  // Every data flip of a period has left for the window memory by s + T_SCHED - F_LEAD,
  // also in an overrun and in a period whose sequence started late
  logic assert_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_started_q <= 1'b0;
    end else if (start_now) begin
      assert_started_q <= 1'b1;
    end
  end

  flips_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      assert_started_q && period_delay == cycle_t'(T_SCHED - FLAGS_LEAD) |-> flip_out_q == '0);

  // A set takes no update once its block is frozen, so its row flags see every decode. Only
  // crossing updates into sets that are not frozen may still be queued after T_SCHED. The
  // crossing tokens are left out because a group next to a frozen block takes one that its
  // vetoed flips never use.
  logic assert_frozen_drained;
  always_comb begin
    assert_frozen_drained = 1'b1;
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      if (rec_valid_i[tag] && tag_mapped_i[tag] && rec_frozen_i[tag]
          && (own_token_at[tag_slot_i[tag]] != '0 || busy_at[tag_slot_i[tag]])) begin
        assert_frozen_drained = 1'b0;
      end
    end
  end

  frozen_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_frozen_drained);

  // A drain ends once everything has stayed drained for SETTLE cycles
  drain_settles_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SEQ_DRAIN && all_drained && !abort && !start_now) [* SETTLE] |=>
      state_q != SEQ_DRAIN);

  // a shortened period keeps its last pass free of the veto
  short_period_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      newest_slow_q
  ) |-> passes_q >= 4'd3 && veto_short_q + 4'd2 <= passes_q);
`endif

endmodule
