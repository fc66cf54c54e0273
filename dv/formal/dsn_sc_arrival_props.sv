// Arrival unit at the formal size, with its link of the stored-syndrome invariant. We follow
// the words it takes in with our own GF(2^5) arithmetic: every counted word gives the row
// half of its row, and a block whose 16 words came in order from its row 0, with no flush
// after it, gives the column half of the next set. The unit must send exactly these, four
// cycles after the words, and the column load one cycle after its completion.
module dsn_sc_arrival_props #(
    // Invariants for an induction, left out of a bounded or cover run
    parameter bit INVARIANTS = 1'b1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               valid_i,
    input logic                               arrival_ahead_i,
    input logic [ dsn_formal_pkg::WORD_W-1:0] data_i,
    input logic [ dsn_formal_pkg::ADDR_W-1:0] addr_i,
    input logic [dsn_formal_pkg::INDEX_W-1:0] word_index_i,
    input logic [dsn_formal_pkg::FRAME_W-1:0] frame_index_i,
    input logic                               mf_locked_i,
    input logic                               staircase_i,
    input logic                               mode_unknown_i,
    input logic                               flush_i
);

  import dsn_fec_pkg::*;

  // Port types of this size, under names of their own so that the package's full-size types
  // of the same names cannot stand in for them
  typedef dsn_formal_pkg::rx_word_t word_t;
  typedef dsn_formal_pkg::row_syn_t row_t;
  typedef dsn_formal_pkg::col_load_t load_t;
  typedef dsn_formal_pkg::blk_event_t event_t;

  localparam dsn_cfg_t CFG = DSN_CFG_FORMAL;
  localparam int unsigned BLOCK = CFG.block_size;
  localparam int unsigned WORD_BITS = CFG.word_width;
  localparam int unsigned STATE_BITS = state_width(CFG);
  localparam int unsigned INDEX_W = dsn_formal_pkg::INDEX_W;
  localparam int unsigned FRAME_W = dsn_formal_pkg::FRAME_W;
  localparam int unsigned FIELD = CFG.field_degree;
  localparam int unsigned ORDER = (1 << FIELD) - 1;
  localparam int unsigned LAST_BCH = 2 * BLOCK - 3;
  localparam logic [FIELD:0] POLY = 6'b100101;
  localparam int unsigned LATENCY = 4;
  // Cycles from a completion to its column load
  localparam int unsigned LOAD_LAG = 1;

  typedef logic [STATE_BITS-1:0] state_t;

  // State of the word with only position p set, from the small code: S1 = a^(29 - p) in bits
  // 4:0, S3 = a^(3 (29 - p)) in bits 9:5, P0 in bit 10 and P1 in bit 11
  function automatic logic [FIELD-1:0] alpha_power(int unsigned exponent);
    logic [FIELD:0] value;
    value = 1;
    for (int unsigned step = 0; step < exponent % ORDER; step++) begin
      value = value << 1;
      if (value[FIELD]) value ^= POLY;
    end
    return value[FIELD-1:0];
  endfunction

  function automatic state_t position_state(int unsigned position);
    state_t state;
    state = '0;
    if (position <= LAST_BCH) begin
      state[FIELD-1:0]       = alpha_power(LAST_BCH - position);
      state[2*FIELD-1:FIELD] = alpha_power(3 * (LAST_BCH - position));
    end
    if (position < BLOCK || position == LAST_BCH + 1) begin
      state[2*FIELD] = 1'b1;
    end else begin
      state[2*FIELD+1] = 1'b1;
    end
    return state;
  endfunction

  typedef state_t [2*BLOCK-1:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_value;
    for (int unsigned position = 0; position < 2 * BLOCK; position++) begin
      table_value[position] = position_state(position);
    end
    return table_value;
  endfunction

  localparam position_table_t POSITION = position_table();

  // Word bit i is row bit i. Row half: position 16 + i. Column half: bit c of row r is
  // position r of component c of the next set.
  function automatic state_t row_state(logic [WORD_BITS-1:0] data);
    state_t state;
    state = '0;
    for (int unsigned bit_index = 0; bit_index < WORD_BITS; bit_index++) begin
      if (data[bit_index]) state ^= POSITION[BLOCK+bit_index];
    end
    return state;
  endfunction

  // Design under proof
  word_t                     word;
  row_t   [ARRIVAL_ROWS-1:0] rows;
  load_t                     col_load;
  event_t                    complete;

  always_comb begin
    word              = '0;
    word.valid        = valid_i;
    word.data         = data_i;
    word.addr         = addr_i;
    word.word_index   = word_index_i;
    word.frame_index  = frame_index_i;
    word.mf_locked    = mf_locked_i;
    word.mode         = staircase_i ? MODE_STAIRCASE : MODE_RS;
    word.mode_unknown = mode_unknown_i;
    word.flush        = flush_i;
  end

  dsn_sc_arrival #(
      .CFG        (CFG),
      .rx_word_t  (word_t),
      .row_syn_t  (row_t),
      .col_load_t (load_t),
      .blk_event_t(event_t)
  ) u_arrival (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_i    (word),
      .row_syn_o (rows),
      .col_load_o(col_load),
      .complete_o(complete)
  );

  // The word stream as the aligner gives it, and what the store relies on
  dsn_border_arrival_window #(
      .CFG      (CFG),
      .rx_word_t(word_t),
      .ROLE     (dsn_link_pkg::LINK_SHARED),
      .GAP      (2)
  ) u_window_border (
      .clk          (clk),
      .rst_n        (rst_n),
      .word         (word),
      .arrival_ahead(arrival_ahead_i)
  );

  dsn_border_arrival_store #(
      .CFG        (CFG),
      .row_syn_t  (row_t),
      .col_load_t (load_t),
      .blk_event_t(event_t),
      .ROLE       (dsn_link_pkg::LINK_DRIVER),
      .LOAD_LAG   (LOAD_LAG)
  ) u_store_border (
      .clk     (clk),
      .rst_n   (rst_n),
      .row_syn (rows),
      .col_load(col_load),
      .complete(complete)
  );

  // Words three cycles late, so that our sums line up with the unit's last pipeline stage
  typedef struct packed {
    logic                 valid;
    logic                 counts;
    logic                 flush;
    logic [WORD_BITS-1:0] data;
    logic [INDEX_W-1:0]   index;
    logic [FRAME_W-1:0]   frame;
  } taken_t;

  taken_t               taken;
  taken_t [LATENCY-2:0] late;

  always_comb begin
    taken.valid  = valid_i;
    taken.counts = valid_i && mf_locked_i && staircase_i;
    taken.flush  = flush_i;
    taken.data   = data_i;
    taken.index  = word_index_i;
    taken.frame  = frame_index_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late <= '0;
    end else begin
      late <= {late[LATENCY-3:0], taken};
    end
  end

  // Chain of the block in progress: its words so far came in order from row 0, all counted
  // and with no flush after row 0 (a flush with row 0 itself starts the chain). A word follows the last valid word when it is the next
  // word of the same frame, or word 0 of the next frame after the last word of a frame.
  taken_t               word_late;
  logic                 last_seen;
  logic   [INDEX_W-1:0] last_index;
  logic   [FRAME_W-1:0] last_frame;
  logic                 chain;
  logic   [FRAME_W-1:0] chain_frame;
  state_t [  BLOCK-1:0] columns;
  logic                 chain_next;
  state_t [  BLOCK-1:0] columns_next;
  logic                 follows;

  assign word_late = late[LATENCY-2];

  always_comb begin
    if (last_index == INDEX_W'(BLOCK - 1)) begin
      follows = word_late.index == '0 && word_late.frame == last_frame + 1'b1;
    end else begin
      follows = word_late.index == last_index + 1'b1 && word_late.frame == last_frame;
    end
    chain_next   = chain;
    columns_next = columns;
    // A flush ends the chain even without a word
    if (word_late.flush) begin
      chain_next = 1'b0;
    end
    if (word_late.valid) begin
      if (!word_late.counts) begin
        chain_next = 1'b0;
      end else if (word_late.index == '0) begin
        chain_next   = 1'b1;
        columns_next = '0;
      end else if (!last_seen || !follows) begin
        chain_next = 1'b0;
      end
      for (int unsigned row = 0; row < BLOCK; row++) begin
        for (int unsigned column = 0; column < BLOCK; column++) begin
          if (word_late.index == INDEX_W'(row) && word_late.data[column]) begin
            columns_next[column] ^= POSITION[row];
          end
        end
      end
    end
  end

  // Expected outputs
  logic                 row_due;
  logic   [FRAME_W-1:0] row_block;
  logic   [INDEX_W-1:0] row_index;
  state_t               row_value;
  logic                 load_due;
  logic   [FRAME_W-1:0] load_block;
  state_t [  BLOCK-1:0] load_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
      chain     <= 1'b0;
      row_due   <= 1'b0;
      load_due  <= 1'b0;
    end else begin
      if (word_late.valid) begin
        last_seen <= 1'b1;
      end
      chain    <= chain_next && !(word_late.valid && word_late.index == INDEX_W'(BLOCK - 1));
      row_due  <= word_late.counts;
      load_due <= word_late.valid && chain_next && word_late.index == INDEX_W'(BLOCK - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (word_late.valid) begin
      last_index <= word_late.index;
      last_frame <= word_late.frame;
    end
    if (word_late.valid && word_late.counts && word_late.index == '0) begin
      chain_frame <= word_late.frame;
    end
    columns    <= columns_next;
    row_block  <= word_late.frame;
    row_index  <= word_late.index;
    row_value  <= row_state(word_late.data);
    load_block <= word_late.frame;
    load_value <= columns_next;
  end

  // The column load follows its completion
  logic   [LOAD_LAG:0]              load_late;
  logic   [LOAD_LAG:0][FRAME_W-1:0] load_late_block;
  state_t [LOAD_LAG:0][  BLOCK-1:0] load_late_value;

  assign load_late[0]       = load_due;
  assign load_late_block[0] = load_block;
  assign load_late_value[0] = load_value;

  for (genvar age = 1; age <= LOAD_LAG; age++) begin : g_lag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_late[age] <= 1'b0;
      end else begin
        load_late[age] <= load_late[age-1];
      end
    end

    always_ff @(posedge clk) begin
      load_late_block[age] <= load_late_block[age-1];
      load_late_value[age] <= load_late_value[age-1];
    end
  end

  // Checks
  logic row_ok;
  logic load_ok;

  always_comb begin
    row_ok = rows[0].valid == row_due;
    if (row_due) begin
      row_ok &= rows[0].block == row_block && rows[0].row == row_index
          && rows[0].state == row_value;
    end
    load_ok = complete.valid == load_due && col_load.valid == load_late[LOAD_LAG];
    if (load_due) begin
      load_ok &= complete.block == load_block;
    end
    if (load_late[LOAD_LAG]) begin
      load_ok &= col_load.block == load_late_block[LOAD_LAG]
          && col_load.state == load_late_value[LOAD_LAG];
    end
  end

`ifdef FORMAL
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      row_p : assert (row_ok);
      load_p : assert (load_ok);
    end
  end

  // Not vacuous: a nonzero column load, and one after a flush and after a mode change
  logic flushed;
  logic switched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed  <= 1'b0;
      switched <= 1'b0;
    end else begin
      if (valid_i && flush_i) flushed <= 1'b1;
      if (valid_i && !staircase_i) switched <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      row_c : cover (rows[0].valid && rows[0].state != '0);
      load_c : cover (col_load.valid && col_load.state != '0);
      flushed_c : cover (col_load.valid && flushed);
      switched_c : cover (col_load.valid && switched);
    end
  end

  if (INVARIANTS) begin : g_invariants
    // The unit's last valid word is the newest of the three words in its pipeline, or ours
    logic               last_valid;
    logic [INDEX_W-1:0] last_word;
    logic [FRAME_W-1:0] last_word_frame;
    logic               order_ok;
    logic               chain_ok;
    logic [        1:0] open_blocks;

    always_comb begin
      last_valid      = last_seen;
      last_word       = last_index;
      last_word_frame = last_frame;
      for (int stage = LATENCY - 2; stage >= 0; stage--) begin
        if (late[stage].valid) begin
          last_valid      = 1'b1;
          last_word       = late[stage].index;
          last_word_frame = late[stage].frame;
        end
      end
      order_ok = u_arrival.last_seen_q == last_valid
          && (!last_valid || (u_arrival.last_word_q == last_word
          && u_arrival.last_frame_q == last_word_frame));

      // Only the block of our chain may complete, and its column sums are ours
      open_blocks = '0;
      if (chain) open_blocks[chain_frame[0]] = 1'b1;
      chain_ok = u_arrival.block_ok_q == open_blocks;
      if (chain) begin
        for (int unsigned column = 0; column < BLOCK; column++) begin
          if (u_arrival.column_q[chain_frame[0]][column] != columns[column][STATE_BITS-2:0]
              || columns[column][STATE_BITS-1]) begin
            chain_ok = 1'b0;
          end
        end
      end
      // A finished block's sums stay in its accumulator until the load has read them
      for (int unsigned age = 0; age <= LOAD_LAG; age++) begin
        if (load_late[age]) begin
          for (int unsigned column = 0; column < BLOCK; column++) begin
            if (u_arrival.column_q[load_late_block[age][0]][column]
                != load_late_value[age][column][STATE_BITS-2:0]
                || load_late_value[age][column][STATE_BITS-1]) begin
              chain_ok = 1'b0;
            end
          end
        end
      end
      if (load_due && u_arrival.complete_buffer_q != load_block[0]) begin
        chain_ok = 1'b0;
      end
      if (load_late[LOAD_LAG] && u_arrival.load_buffer_q != load_late_block[LOAD_LAG][0]) begin
        chain_ok = 1'b0;
      end

      // A chain ends at its last row, and its newest word is the last valid one we saw
      if (chain && (load_due || !last_seen || last_frame != chain_frame
          || last_index == INDEX_W'(BLOCK - 1))) begin
        chain_ok = 1'b0;
      end
    end

    always_comb begin
      if (rst_n) begin
        order_p : assert (order_ok);
        chain_p : assert (chain_ok);
      end
    end
  end
`else
  default clocking @(posedge clk);
  endclocking

  row_a :
  assert property (disable iff (!rst_n) row_ok);

  load_a :
  assert property (disable iff (!rst_n) load_ok);
`endif

endmodule
