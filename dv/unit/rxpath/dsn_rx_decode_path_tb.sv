// Random test of the receive decode path at the formal size, with a shadow of the window bits
module dsn_rx_decode_path_tb;

  import dsn_fec_pkg::*;

  localparam dsn_cfg_t CFG = DSN_CFG_FORMAL;
  localparam int unsigned N = CFG.block_size;
  localparam int unsigned WORD_BITS = CFG.word_width;
  localparam int unsigned WIN_WORDS = win_words(CFG);
  localparam int unsigned ADDR_W = $clog2(WIN_WORDS);
  localparam int unsigned INDEX_W = $clog2(frame_words(CFG));
  localparam int unsigned FRAME_W = $clog2(CFG.mf_frames);
  localparam int unsigned FLIPS = CFG.lanes * CFG.t;
  localparam int unsigned LAT_W = latency_width(CFG);
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAG_COUNT = dsn_sched_pkg::TAGS;
  localparam int unsigned MF_FRAMES = CFG.mf_frames;
  localparam int unsigned WORD_GAP = CFG.word_gap;
  localparam int unsigned F_LEAD = 6;
  localparam int unsigned T_STOP = 64;
  localparam int unsigned RING = 32;
  localparam int unsigned CYCLE_LIMIT = 200000;
  // Cycles without decode activity before the stored states must match the bits
  localparam int unsigned SETTLE = 16;

  typedef logic [11:0] state_t;
  typedef logic [WORD_BITS-1:0] word_t;

  // GF(2^5) with x^5 + x^2 + 1, and the state of a single set position
  logic [4:0] gf_exp[31];
  state_t position_state[32];
  logic [11:0] parity_of_state[4096];

  initial begin
    logic [4:0] value;
    bit filled[4096];
    value = 5'd1;
    for (int i = 0; i < 31; i++) begin
      gf_exp[i] = value;
      value = {value[3:0], 1'b0} ^ (value[4] ? 5'b00101 : 5'b00000);
    end
    for (int p = 0; p < 32; p++) begin
      state_t state;
      state = '0;
      if (p <= 29) begin
        state[4:0] = gf_exp[(29-p)%31];
        state[9:5] = gf_exp[(3*(29-p))%31];
      end
      if (p < 16 || p == 30) state[10] = 1'b1;
      if ((p >= 16 && p <= 29) || p == 31) state[11] = 1'b1;
      position_state[p] = state;
    end
    // Row bits 4 to 15 (positions 20 to 31) map one to one onto the 12 state bits
    for (int s = 0; s < 4096; s++) filled[s] = 1'b0;
    for (int parity = 0; parity < 4096; parity++) begin
      state_t state;
      state = '0;
      for (int b = 0; b < 12; b++) if (parity[b]) state ^= position_state[20+b];
      if (filled[state]) $fatal(1, "parity positions do not span the state");
      filled[state] = 1'b1;
      parity_of_state[state] = 12'(parity);
    end
  end

  function automatic state_t row_half(word_t row);
    state_t state = '0;
    for (int i = 0; i < N; i++) if (row[i]) state ^= position_state[N+i];
    return state;
  endfunction

  // Column c of a block as the column half of the next set
  function automatic state_t column_half(word_t rows[N], int c);
    state_t state = '0;
    for (int p = 0; p < N; p++) if (rows[p][c]) state ^= position_state[p];
    return state;
  endfunction

  // Clock, reset and the wrapper's inputs
  logic clk;
  logic rst_n;
  logic word_valid_ahead;
  word_t word_data;
  logic [ADDR_W-1:0] word_addr;
  logic [INDEX_W-1:0] word_index;
  logic [FRAME_W-1:0] frame_index;
  logic mf_locked;
  fec_mode_e mode;
  logic mode_unknown;
  logic flush;
  logic [LAT_W-1:0] latency;
  logic [3:0] passes;
  logic [3:0] veto_passes;

  logic [FLIPS-1:0] flip_valid;
  logic [FLIPS-1:0][ADDR_W-1:0] flip_addr;
  logic [FLIPS-1:0][$clog2(WORD_BITS)-1:0] flip_bit;
  logic flips_offered;
  logic flips_taken;
  logic complete_valid;
  logic [2:0] complete_block;
  logic flags_valid;
  logic [2:0] flags_block;
  logic flags_protected;
  logic [N-1:0] bad_row;
  logic [9:0] uncorr_rows;
  logic overrun;
  logic dec_active;
  logic client_valid;
  word_t client_data;
  logic [INDEX_W-1:0] client_index;
  logic [FRAME_W-1:0] client_frame;
  logic client_mf_locked;
  fec_mode_e client_mode;
  logic client_mode_unknown;
  logic client_early;
  flip_count_t flip_count;
  logic early;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dsn_rx_decode_path_formal u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .test_mode_i          (1'b0),
      .word_valid_ahead_i   (word_valid_ahead),
      .word_data_i          (word_data),
      .word_addr_i          (word_addr),
      .word_index_i         (word_index),
      .frame_index_i        (frame_index),
      .mf_locked_i          (mf_locked),
      .mode_i               (mode),
      .mode_unknown_i       (mode_unknown),
      .flush_i              (flush),
      .latency_i            (latency),
      .passes_i             (passes),
      .veto_passes_i        (veto_passes),
      .flip_valid_o         (flip_valid),
      .flip_addr_o          (flip_addr),
      .flip_bit_o           (flip_bit),
      .flips_offered_o      (flips_offered),
      .flips_taken_o        (flips_taken),
      .complete_valid_o     (complete_valid),
      .complete_block_o     (complete_block),
      .flags_valid_o        (flags_valid),
      .flags_block_o        (flags_block),
      .flags_protected_o    (flags_protected),
      .bad_row_o            (bad_row),
      .uncorr_rows_o        (uncorr_rows),
      .overrun_o            (overrun),
      .dec_active_o         (dec_active),
      .client_valid_o       (client_valid),
      .client_data_o        (client_data),
      .client_index_o       (client_index),
      .client_frame_o       (client_frame),
      .client_mf_locked_o   (client_mf_locked),
      .client_mode_o        (client_mode),
      .client_mode_unknown_o(client_mode_unknown),
      .client_early_o       (client_early),
      .flip_count_o         (flip_count),
      .early_o              (early)
  );

  // Blocks as sent and as stored, in a ring by sequence number
  typedef struct {
    int     number;
    int     tag;
    bit     staircase;
    bit     chain_start;     // first staircase block after an RS stretch
    bit     follows;         // the block before it is the one before it in the same chain
    bit     whole;
    bit     complete;
    int     rows_in;
    int     epoch;           // resets and flushes seen before its first word
    longint complete_cycle;
    word_t  sent[N];
    word_t  received[N];
    word_t  stored[N];
  } block_t;

  block_t blocks[RING];

  // Window words, by address
  typedef struct {
    bit                 live;
    int                 block;
    int                 row;
    longint             arrival;
    logic [INDEX_W-1:0] index;
    logic [FRAME_W-1:0] frame;
    logic               locked;
    fec_mode_e          mode;
    logic               unknown;
  } slot_word_t;

  slot_word_t window                                   [WIN_WORDS];

  // Checker state
  longint     cycle;
  longint     arrivals;  // words since reset
  longint     departed;  // words that left since reset
  int         epoch;
  int         newest_block;
  int         errors;
  int         quiet_run;
  int         lat_value;

  // Counts that show what the run exercised
  int         count_flips;
  int         count_groups;
  int         count_departures;
  int         count_early;
  int         count_state_checks;
  int         count_set_checks;
  int         count_flushes;
  int         count_chain_starts;
  int         count_resets;
  int         count_stops;
  int         count_bad_flag_rows;
  int         count_overruns;
  int         count_rows_sent;
  int         count_loads_sent;
  int         count_slot_checks;

  // Failures by check, so that the summary names every check that failed
  int         failed_by_check                          [string];

  function automatic void fail(string check, string what);
    errors++;
    if (!failed_by_check.exists(check)) failed_by_check[check] = 0;
    failed_by_check[check]++;
    if (failed_by_check[check] <= 5) $display("[%0d] FAIL %s: %s", cycle, check, what);
  endfunction

  // State of component c of set k from the stored bits
  function automatic state_t set_state(int k, int c);
    state_t state;
    block_t current;
    block_t previous;
    word_t rows[N];
    current = blocks[k%RING];
    state   = row_half(current.stored[c]);
    if (!current.chain_start) begin
      previous = blocks[(k+RING-1)%RING];
      rows = previous.stored;
      state ^= column_half(rows, c);
    end
    return state;
  endfunction

  // Stored state of component c in a store slot
  function automatic state_t stored_state(int slot, int c);
    int entry;
    entry = c / LANES;
    case (c % LANES)
      0: return u_dut.u_sc_decode_core.u_store.g_lane[0].u_lane.state_q[slot][entry];
      1: return u_dut.u_sc_decode_core.u_store.g_lane[1].u_lane.state_q[slot][entry];
      2: return u_dut.u_sc_decode_core.u_store.g_lane[2].u_lane.state_q[slot][entry];
      default: return u_dut.u_sc_decode_core.u_store.g_lane[3].u_lane.state_q[slot][entry];
    endcase
  endfunction

  // A set can be compared once both its blocks are in the shadow whole, from the same chain
  // and after the last flush, and its newest block has had time to land
  function automatic bit set_known(int k);
    block_t current;
    block_t previous;
    current = blocks[k%RING];
    if (current.number != k || !current.whole || !current.complete || current.epoch != epoch)
      return 0;
    if (cycle < current.complete_cycle + SETTLE) return 0;
    if (k < newest_block - 4) return 0;
    if (current.chain_start) return 1;
    if (!current.follows) return 0;
    previous = blocks[(k+RING-1)%RING];
    return previous.number == k - 1 && previous.whole && previous.epoch == epoch;
  endfunction

  // Invariant 1: every stored state equals the state of the stored bits
  task automatic check_store();
    dsn_sched_pkg::slot_t [TAG_COUNT-1:0] tag_slot;
    logic [TAG_COUNT-1:0] tag_mapped;
    logic [dsn_sched_pkg::SLOTS-1:0] busy;
    tag_slot = u_dut.u_sc_decode_core.u_store.tag_slot_i;
    tag_mapped = u_dut.u_sc_decode_core.u_store.tag_mapped_i;
    busy = u_dut.u_sc_decode_core.u_store.slot_busy_o;
    if (!u_dut.u_sc_decode_core.u_store.queues_empty_o || quiet_run < SETTLE) return;
    for (int tag = 0; tag < TAG_COUNT; tag++) begin
      int k;
      bit shared;
      if (!tag_mapped[tag] || busy[tag_slot[tag]]) continue;
      shared = 0;
      for (int other = 0; other < TAG_COUNT; other++)
      if (other != tag && tag_mapped[other] && tag_slot[other] == tag_slot[tag]) shared = 1;
      if (shared) continue;
      // newest block with this tag
      k = -1;
      for (int i = 0; i < RING; i++)
      if (blocks[i].number >= 0 && blocks[i].tag == tag && blocks[i].number > k)
        k = blocks[i].number;
      if (k < 0 || !set_known(k)) continue;
      count_set_checks++;
      for (int c = 0; c < N; c++) begin
        state_t expect_state;
        state_t got;
        expect_state = set_state(k, c);
        got = stored_state(int'(tag_slot[tag]), c);
        count_state_checks++;
        if (got !== expect_state)
          fail("invariant 1", $sformatf(
               "set %0d (tag %0d) component %0d stores %03x, its bits give %03x",
               k,
               tag,
               c,
               got,
               expect_state
               ));
      end
    end
  endtask

  // Invariant 2: the flips of a group leave every component they came from at zero
  task automatic check_group(int count, int block_of[FLIPS], int row_of[FLIPS], int col_of[FLIPS]);
    bit found;
    found = 0;
    for (int pick = 0; pick < 2 && !found; pick++) begin
      int k;
      bit good;
      int per_comp[N];
      k = block_of[0] + pick;
      good = 1;
      for (int c = 0; c < N; c++) per_comp[c] = 0;
      for (int f = 0; f < count; f++) begin
        int comp;
        if (block_of[f] == k) comp = row_of[f];
        else if (block_of[f] == k - 1 && !blocks[k%RING].chain_start) comp = col_of[f];
        else begin
          good = 0;
          break;
        end
        per_comp[comp]++;
        if (per_comp[comp] > CFG.t) good = 0;
        else if (blocks[k%RING].number != k || set_state(k, comp) != '0) good = 0;
      end
      found = good;
    end
    if (!found)
      fail("invariant 2", $sformatf(
           "flip group of %0d flips, first at block %0d row %0d bit %0d, leaves no set zero",
           count,
           block_of[0],
           row_of[0],
           col_of[0]
           ));
  endtask

  // Invariant 3 and the stored data: the oldest word departs at min(t + L, arrival of the
  // word that takes its address), with its bits and fields as stored
  task automatic check_departure(bit arriving);
    bit due;
    bit forced;
    int address;
    slot_word_t word;
    address = int'(departed % WIN_WORDS);
    word = window[address];
    due = departed < arrivals && word.live && cycle == word.arrival + lat_value;
    forced = arriving && arrivals - departed >= WIN_WORDS;
    if (due || forced) begin
      word_t data;
      data = blocks[word.block%RING].stored[word.row];
      count_departures++;
      if (forced && !due) count_early++;
      if (!client_valid)
        fail("invariant 3", $sformatf(
             "word %0d (arrived %0d) did not depart", departed, word.arrival));
      else begin
        if (client_data !== data)
          fail("invariant 3", $sformatf(
               "word %0d departs with %04x, stored bits %04x", departed, client_data, data));
        if (client_index !== word.index || client_frame !== word.frame || client_mf_locked !== word.locked
            || client_mode !== word.mode || client_mode_unknown !== word.unknown)
          fail("invariant 3", $sformatf("word %0d departs with other frame fields", departed));
        if (client_early !== (forced && !due))
          fail("invariant 3", $sformatf("word %0d early flag %0b", departed, client_early));
      end
      window[address].live = 0;
      departed++;
    end else if (client_valid) fail("invariant 3", "departure with no word due");
  endtask

  // Stimulus, driven on the falling edge. Every word comes two cycles after its valid ahead.
  bit word_now;
  word_t next_data;
  logic [INDEX_W-1:0] next_index;
  logic [FRAME_W-1:0] next_frame;
  logic next_locked;
  fec_mode_e next_mode;
  logic next_unknown;
  int next_block;
  int next_row;
  bit flush_with_word;

  task automatic idle(int cycles);
    repeat (cycles)
      @(negedge clk) begin
        word_valid_ahead = 1'b0;
        word_now = 1'b0;
        flush = 1'b0;
      end
  endtask

  task automatic send_word(int gap, word_t data, int index, int frame, bit locked,
                           fec_mode_e word_mode, bit unknown, int block, int row);
    @(negedge clk);
    word_valid_ahead = 1'b1;
    word_now = 1'b0;
    flush = 1'b0;
    @(negedge clk);
    word_valid_ahead = 1'b0;
    @(negedge clk);
    word_now = 1'b1;
    flush = flush_with_word;
    flush_with_word = 1'b0;
    word_data = data;
    word_index = INDEX_W'(index);
    frame_index = FRAME_W'(frame);
    mf_locked = locked;
    mode = word_mode;
    mode_unknown = unknown;
    next_block = block;
    next_row = row;
    word_addr = ADDR_W'(arrivals % WIN_WORDS);
    idle(gap - 3);
  endtask

  // Transmit side: staircase blocks with random information bits and channel errors
  int    tx_block;  // sequence number of the next block
  int    tx_frame;  // frame index of the next block
  bit    tx_chain_open;  // the previous block is staircase data of the running chain
  word_t tx_prev                                                                     [N];
  int    ber_per_mille;

  task automatic send_block(fec_mode_e block_mode, bit locked, bit unknown, int stop_row,
                            int stop_cycles);
    block_t b;
    int errors_left;
    b.number = tx_block;
    b.tag = tx_frame;
    b.staircase = block_mode == MODE_STAIRCASE;
    b.chain_start = b.staircase && !tx_chain_open;
    b.follows = b.staircase && tx_chain_open;
    b.whole = b.staircase && locked && !unknown;
    b.complete = 0;
    b.rows_in = 0;
    b.epoch = epoch;
    b.complete_cycle = 0;
    if (b.chain_start) count_chain_starts++;
    for (int r = 0; r < N; r++) begin
      word_t row;
      row = word_t'($urandom);
      if (b.staircase) begin
        state_t state;
        row[WORD_BITS-1:4] = '0;
        state = row_half(row) ^ (b.chain_start ? state_t'(0) : column_half(tx_prev, r));
        row[WORD_BITS-1:4] = parity_of_state[state];
      end
      b.sent[r] = row;
    end
    tx_prev = b.sent;
    tx_chain_open = b.staircase;
    blocks[tx_block%RING] = b;
    for (int r = 0; r < N; r++) begin
      word_t received;
      int gap;
      received = b.sent[r];
      for (int i = 0; i < WORD_BITS; i++)
      if ($urandom_range(999) < ber_per_mille) received[i] = ~received[i];
      // a short burst now and then
      if ($urandom_range(199) == 0) begin
        int start;
        start = $urandom_range(WORD_BITS - 1);
        for (int i = start; i < WORD_BITS && i < start + 6; i++) received[i] = ~received[i];
      end
      blocks[tx_block%RING].received[r] = received;
      blocks[tx_block%RING].stored[r] = received;
      gap = WORD_GAP + (($urandom_range(9) == 0) ? $urandom_range(12) : 0);
      if (r == stop_row) begin
        gap += stop_cycles;
        count_stops++;
      end
      send_word(gap, received, r, tx_frame, locked, block_mode, unknown, tx_block, r);
    end
    tx_block++;
    tx_frame = (tx_frame + 1) % MF_FRAMES;
  endtask

  // A far-end restart: a flush, then a new chain that locks after two frames at another
  // frame position
  task automatic restart_stream(int rows_sent, bit with_word);
    block_t b;
    b = blocks[tx_block%RING];
    // part of a block, then the new stream
    b.number = tx_block;
    b.tag = tx_frame;
    b.staircase = 1;
    b.chain_start = 0;
    b.follows = 0;
    b.whole = 0;
    b.complete = 0;
    b.rows_in = 0;
    b.epoch = epoch;
    for (int r = 0; r < N; r++) b.sent[r] = word_t'($urandom);
    b.stored = b.sent;
    b.received = b.sent;
    blocks[tx_block%RING] = b;
    for (int r = 0; r < rows_sent; r++)
      send_word(WORD_GAP, b.sent[r], r, tx_frame, 1'b1, MODE_STAIRCASE, 1'b0, tx_block, r);
    tx_block++;
    // the flush comes alone or with the first word of the new stream
    if (with_word) flush_with_word = 1'b1;
    else begin
      @(negedge clk);
      flush = 1'b1;
      word_valid_ahead = 1'b0;
      word_now = 1'b0;
      @(negedge clk);
      flush = 1'b0;
      idle(WORD_GAP);
    end
    count_flushes++;
    tx_chain_open = 0;
    tx_frame = $urandom_range(MF_FRAMES - 1);
    for (int f = 0; f < 2; f++) send_block(MODE_STAIRCASE, 1'b0, 1'b1, -1, 0);
  endtask

  task automatic reset_path(int new_latency, int new_passes, int new_veto_passes);
    @(negedge clk);
    rst_n = 1'b0;
    word_valid_ahead = 1'b0;
    word_now = 1'b0;
    flush = 1'b0;
    latency = LAT_W'(new_latency);
    passes = 4'(new_passes);
    veto_passes = 4'(new_veto_passes);
    // the shadow forgets its blocks once the path is in reset, not before
    for (int i = 0; i < RING; i++) blocks[i].number = -1;
    newest_block = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tx_chain_open = 0;
    tx_frame = $urandom_range(MF_FRAMES - 1);
    count_resets++;
  endtask

  // One segment between resets: staircase traffic, a line stop, an RS multiframe and a switch
  // back, a flush with a restart, and more staircase traffic
  task automatic run_segment(int blocks_count);
    for (int i = 0; i < blocks_count; i++) begin
      int stop_row;
      int stop_cycles;
      stop_row = -1;
      stop_cycles = 0;
      ber_per_mille = ($urandom_range(3) == 0) ? 0 : $urandom_range(5, 40);
      if (i == blocks_count / 3) begin
        stop_row = $urandom_range(N - 1);
        stop_cycles = $urandom_range(T_STOP + 10, 3 * T_STOP);
      end
      if (i == blocks_count / 2) begin
        // RS from the next multiframe boundary for one multiframe
        while (tx_frame != 0) send_block(MODE_STAIRCASE, 1'b1, 1'b0, -1, 0);
        for (int f = 0; f < MF_FRAMES; f++) send_block(MODE_RS, 1'b1, 1'b0, -1, 0);
      end
      // flushes alone and with the first word of the new stream, in turn
      if (i == 2 * blocks_count / 3)
        restart_stream($urandom_range(1, N - 1), count_flushes % 2 == 1);
      send_block(MODE_STAIRCASE, 1'b1, 1'b0, stop_row, stop_cycles);
    end
  endtask

  // Link 1 at its output: every row state and column load that the arrival unit sends is
  // the state of the words as they arrived, for the newest block with its tag
  function automatic int newest_with_tag(int tag);
    int k;
    k = -1;
    for (int i = 0; i < RING; i++)
    if (blocks[i].number >= 0 && blocks[i].tag == tag && blocks[i].number > k) k = blocks[i].number;
    return k;
  endfunction

  task automatic check_arrival();
    for (int index = 0; index < ARRIVAL_ROWS; index++) begin
      int k;
      if (!u_dut.rows[index].valid) continue;
      count_rows_sent++;
      k = newest_with_tag(int'(u_dut.rows[index].block));
      if (k < 0 || blocks[k%RING].rows_in <= int'(u_dut.rows[index].row))
        fail("arrival", $sformatf(
             "row state for row %0d of tag %0d, which has not arrived",
             u_dut.rows[index].row,
             u_dut.rows[index].block
             ));
      else if (u_dut.rows[index].state !== row_half(blocks[k%RING].received[u_dut.rows[index].row]))
        fail("arrival", $sformatf(
             "row state of block %0d row %0d is %03x, its word gives %03x",
             k,
             u_dut.rows[index].row,
             u_dut.rows[index].state,
             row_half(
                 blocks[k%RING].received[u_dut.rows[index].row]
             )
             ));
    end
    if (u_dut.col.valid) begin
      int k;
      word_t rows[N];
      count_loads_sent++;
      k = newest_with_tag(int'(u_dut.col.block));
      if (k < 0 || !blocks[k%RING].complete)
        fail("arrival", $sformatf("column load of tag %0d, which is not complete", u_dut.col.block
             ));
      else begin
        rows = blocks[k%RING].received;
        for (int c = 0; c < N; c++)
        if (u_dut.col.state[c] !== column_half(rows, c))
          fail("arrival", $sformatf(
               "column load of block %0d column %0d is %03x, its words give %03x",
               k,
               c,
               u_dut.col.state[c],
               column_half(
                   rows, c
               )
               ));
      end
    end
  endtask

  // Link 3 at the store: every component holds the XOR of what was sent to it since its slot
  // was last cleared, the inputs of the clear's own cycle included. Compared once the slot has
  // had no input and no queued update for a few cycles. An input up to two cycles before a
  // clear may land before or after it, so such a slot is left alone until its next clear.
  localparam int unsigned SLOT_COUNT = dsn_sched_pkg::SLOTS;
  localparam int unsigned STORE_QUIET = 4;

  state_t sent_sum  [SLOT_COUNT] [N];
  int     slot_idle [SLOT_COUNT];
  bit     slot_known[SLOT_COUNT];

  function automatic void store_input(int slot, int c, state_t value);
    sent_sum[slot][c] ^= value;
    slot_idle[slot] = 0;
  endfunction

  task automatic check_store_inputs();
    dsn_sched_pkg::slot_t [TAG_COUNT-1:0] tag_slot;
    logic [TAG_COUNT-1:0] tag_mapped;
    tag_slot   = u_dut.u_sc_decode_core.u_store.tag_slot_i;
    tag_mapped = u_dut.u_sc_decode_core.u_store.tag_mapped_i;
    for (int slot = 0; slot < SLOT_COUNT; slot++) slot_idle[slot]++;
    if (u_dut.u_sc_decode_core.u_store.clear_valid_i) begin
      int slot;
      slot = int'(u_dut.u_sc_decode_core.u_store.clear_slot_i);
      slot_known[slot] = slot_idle[slot] > 2;
      for (int c = 0; c < N; c++) sent_sum[slot][c] = '0;
      slot_idle[slot] = 0;
    end
    for (int index = 0; index < ARRIVAL_ROWS; index++) begin
      if (u_dut.u_sc_decode_core.u_store.row_syn_i[index].valid
          && tag_mapped[u_dut.u_sc_decode_core.u_store.row_syn_i[index].block])
        store_input(int'(tag_slot[u_dut.u_sc_decode_core.u_store.row_syn_i[index].block]),
                    int'(u_dut.u_sc_decode_core.u_store.row_syn_i[index].row),
                    u_dut.u_sc_decode_core.u_store.row_syn_i[index].state);
    end
    if (u_dut.u_sc_decode_core.u_store.col_valid_i)
      for (int c = 0; c < N; c++)
        store_input(int'(u_dut.u_sc_decode_core.u_store.col_slot_i), c,
                    u_dut.u_sc_decode_core.u_store.col_load_i.state[c]);
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_dut.u_sc_decode_core.u_store.own_i[lane].valid)
        store_input(int'(u_dut.u_sc_decode_core.u_store.own_i[lane].slot),
                    int'(u_dut.u_sc_decode_core.u_store.own_i[lane].entry) * LANES + lane,
                    u_dut.u_sc_decode_core.u_store.own_i[lane].value);
      for (int port = 0; port < dsn_sched_pkg::UPD_PORTS; port++)
      if (u_dut.u_sc_decode_core.u_store.upd_i[lane][port].valid)
        store_input(int'(u_dut.u_sc_decode_core.u_store.upd_i[lane][port].slot),
                    int'(u_dut.u_sc_decode_core.u_store.upd_i[lane][port].entry) * LANES + lane,
                    u_dut.u_sc_decode_core.u_store.upd_i[lane][port].value);
    end
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (!slot_known[slot] || slot_idle[slot] < STORE_QUIET
          || u_dut.u_sc_decode_core.u_store.slot_busy_o[slot])
        continue;
      count_slot_checks++;
      for (int c = 0; c < N; c++)
      if (stored_state(slot, c) !== sent_sum[slot][c])
        fail("store", $sformatf(
             "store slot %0d component %0d holds %03x, its inputs add up to %03x",
             slot,
             c,
             stored_state(
                 slot, c
             ),
             sent_sum[slot][c]
             ));
    end
  endtask

  // Checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals  = 0;
      departed  = 0;
      quiet_run = 0;
      for (int a = 0; a < WIN_WORDS; a++) window[a].live = 0;
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        slot_known[slot] = 0;
        slot_idle[slot]  = 0;
      end
      epoch = epoch + 1;
      lat_value = int'(latency);
    end else begin
      quiet_run = (dec_active || flips_offered) ? 0 : quiet_run + 1;

      // departures first, since an arrival can push the oldest word out in its own cycle
      check_departure(word_now);

      // flips taken into the shadow, then the group check
      if (flips_taken) begin
        int count;
        int block_of[FLIPS];
        int row_of  [FLIPS];
        int col_of  [FLIPS];
        count = 0;
        for (int f = 0; f < FLIPS; f++) begin
          if (!flip_valid[f]) continue;
          if (!window[flip_addr[f]].live) begin
            fail("flips", $sformatf("flip to address %0d, which holds no word", flip_addr[f]));
            continue;
          end
          block_of[count] = window[flip_addr[f]].block;
          row_of[count]   = window[flip_addr[f]].row;
          col_of[count]   = int'(flip_bit[f]);
          if (!blocks[block_of[count]%RING].whole)
            fail("flips", $sformatf("flip into block %0d, which is not whole", block_of[count]));
          if (cycle + F_LEAD > window[flip_addr[f]].arrival + lat_value)
            fail("flips", $sformatf(
                 "flip into word of block %0d row %0d less than F_LEAD previous it departs",
                 block_of[count],
                 row_of[count]
                 ));
          blocks[block_of[count]%RING].stored[row_of[count]][col_of[count]] ^= 1'b1;
          count++;
          count_flips++;
        end
        if (count == 0) fail("invariant 2", "flip group taken with no flip");
        else begin
          count_groups++;
          check_group(count, block_of, row_of, col_of);
        end
      end

      // arrival
      if (word_now) begin
        int address;
        int k;
        address = int'(arrivals % WIN_WORDS);
        if (word_addr != ADDR_W'(address)) fail("testbench", "testbench address out of step");
        window[address].live = 1;
        window[address].block = next_block;
        window[address].row = next_row;
        window[address].arrival = cycle;
        window[address].index = word_index;
        window[address].frame = frame_index;
        window[address].locked = mf_locked;
        window[address].mode = mode;
        window[address].unknown = mode_unknown;
        arrivals = arrivals + 1;
        k = next_block % RING;
        blocks[k].rows_in++;
        if (next_row == 0) blocks[k].epoch = epoch;
        if (blocks[k].rows_in == N) begin
          blocks[k].complete = 1;
          blocks[k].complete_cycle = cycle;
        end
        if (next_block > newest_block) newest_block = next_block;
      end
      if (flush) epoch = epoch + 1;

      check_arrival();
      check_store_inputs();
      check_store();
      if (flags_valid) count_bad_flag_rows += $countones(bad_row);
      if (overrun) count_overruns++;
      cycle = cycle + 1;
    end
  end

  // Bound on the run
  always @(posedge clk)
    if (cycle > CYCLE_LIMIT)
      $fatal(1, "cycle watchdog: the run did not end by %0d cycles", CYCLE_LIMIT);

  initial begin
    int segment_latency[3];
    errors = 0;
    cycle = 0;
    epoch = 0;
    newest_block = -1;
    count_flips = 0;
    count_groups = 0;
    count_departures = 0;
    count_early = 0;
    count_state_checks = 0;
    count_set_checks = 0;
    count_flushes = 0;
    count_chain_starts = 0;
    count_resets = 0;
    count_stops = 0;
    count_bad_flag_rows = 0;
    count_overruns = 0;
    count_rows_sent = 0;
    count_loads_sent = 0;
    count_slot_checks = 0;
    for (int i = 0; i < RING; i++) blocks[i].number = -1;
    rst_n = 1'b0;
    word_valid_ahead = 1'b0;
    word_now = 1'b0;
    flush = 1'b0;
    flush_with_word = 1'b0;
    word_data = '0;
    word_addr = '0;
    word_index = '0;
    frame_index = '0;
    mf_locked = 1'b0;
    mode = MODE_STAIRCASE;
    mode_unknown = 1'b0;
    latency = '0;
    passes = 4'd4;
    veto_passes = 4'd2;
    tx_block = 0;
    // default L, the smallest L, and an L past the window so that words leave early
    segment_latency[0] = 641;
    segment_latency[1] = 256;
    segment_latency[2] = 900;
    for (int segment = 0; segment < 3; segment++) begin
      reset_path(segment_latency[segment], segment == 1 ? 2 : 4, segment == 1 ? 1 : 2);
      run_segment(30);
      // the first segment ends in a reset under traffic, the others let the window drain
      if (segment > 0) idle(segment_latency[segment] + 50);
    end

    if (count_flips == 0) fail("coverage", "no flip was taken");
    if (count_set_checks == 0) fail("coverage", "no stored set was compared");
    if (count_departures == 0) fail("coverage", "no word departed");
    if (count_rows_sent == 0 || count_loads_sent == 0)
      fail("coverage", "no row state or column load was sent");
    if (count_slot_checks == 0) fail("coverage", "no store slot was compared with its inputs");
    if (count_early == 0) fail("coverage", "no word departed early");
    if (count_flushes == 0 || count_chain_starts == 0) fail("coverage", "no flush or chain start");
    $display(
        "cycles %0d, flips %0d in %0d groups, departures %0d (%0d early), set checks %0d, state checks %0d",
        cycle, count_flips, count_groups, count_departures, count_early, count_set_checks,
        count_state_checks);
    $display(
        "resets %0d, flushes %0d, chain starts %0d, line stops %0d, flagged rows %0d, overruns %0d",
        count_resets, count_flushes, count_chain_starts, count_stops, count_bad_flag_rows,
        count_overruns);
    $display("arrival row states %0d, column loads %0d, store slot checks %0d", count_rows_sent,
             count_loads_sent, count_slot_checks);
    foreach (failed_by_check[check]) $display("%0d failures of %s", failed_by_check[check], check);
    if (errors == 0) $display("1 passed, 0 failed");
    else begin
      $display("0 passed, 1 failed");
      $fatal(1, "%0d failures", errors);
    end
    $finish;
  end

endmodule
