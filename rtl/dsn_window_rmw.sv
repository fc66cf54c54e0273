// Data flips of one window macro. Flips pass an intake register and wait in a queue,
// consecutive flips to one macro row are combined into an XOR mask (up to four taken from
// the queue a cycle), and each mask is applied by a read and a write in cycles where the arrival write and the departure read
// leave the macro free. One read-modify-write is in flight at a time. Staircase flips are
// tagged and counted apart from RS flips, so that the scheduler can check their landing.
module dsn_window_rmw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned PUSHES = 16,
    parameter int unsigned POPS   = 4,
    parameter int unsigned ROWS   = 256,
    parameter int unsigned WIDTH  = 256
) (
    input  logic                                       clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_n,
    // verilator lint_on SYNCASYNCNET
    // queue input
    input  logic [      PUSHES-1:0]                    push_i,
    input  logic [      PUSHES-1:0][ $clog2(ROWS)-1:0] push_row_i,
    input  logic [      PUSHES-1:0][$clog2(WIDTH)-1:0] push_bit_i,
    input  logic                                       push_sc_i,
    output logic                                       room_o,
    // macro port, used only when free_i
    input  logic                                       free_i,
    output logic                                       ce_o,
    output logic                                       we_o,
    output logic [$clog2(ROWS)-1:0]                    addr_o,
    output logic [       WIDTH-1:0]                    wdata_o,
    input  logic [       WIDTH-1:0]                    rdata_i,
    // committed flips by old value
    output logic [ $clog2(WIDTH):0]                    ones_o,
    output logic [ $clog2(WIDTH):0]                    zeros_o,
    // Two flips of one bit cancel in the mask and are missing from the counts above. Each
    // such pair is one flip from 1 and one from 0, by the values the bit had before them.
    output logic [ $clog2(WIDTH):0]                    pairs_o,
    output logic                                       sc_idle_o,
    // another access to a row of this macro, for the hazard checks
    input  logic                                       access_i,
    input  logic [$clog2(ROWS)-1:0]                    access_row_i
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BIT_W = $clog2(WIDTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COLUMN_W = $clog2(PUSHES);
  localparam int unsigned COUNT_W = BIT_W + 1;
  localparam int unsigned LOW_W = BIT_W / 2;
  localparam int unsigned LOW_SIZE = 1 << LOW_W;
  localparam int unsigned HIGH_SIZE = WIDTH / LOW_SIZE;
  localparam int unsigned LANE_BITS = 8;
  localparam int unsigned LANES = WIDTH / LANE_BITS;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_BITS + 1);
  localparam int unsigned FLIPS_W = COUNT_W + 1;

  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_HOLD
  } rmw_state_e;

  typedef struct packed {
    logic             sc;
    logic [ROW_W-1:0] row;
    logic [BIT_W-1:0] bit_index;
  } entry_t;

  // Queue
  entry_t              queue       [DEPTH];
  logic   [ PTR_W-1:0] head;
  logic   [ PTR_W-1:0] tail;
  logic   [   PTR_W:0] used;
  logic   [   PTR_W:0] filled;
  logic   [   PTR_W:0] sc_used;
  logic   [   PTR_W:0] pops;
  entry_t [  POPS-1:0] front;
  logic   [  POPS-1:0] front_valid;
  logic   [   PTR_W:0] pushes;

  // The front entries sit in distinct columns, so each column reads one of its slots and the
  // front picks among columns
  entry_t [PUSHES-1:0] column_head;

  always_comb begin
    for (int c = 0; c < int'(PUSHES); c++) begin
      logic [PTR_W-COLUMN_W-1:0] slot;
      slot = head[PTR_W-1:COLUMN_W] + (PTR_W - COLUMN_W)'(COLUMN_W'(c) < head[COLUMN_W-1:0]);
      column_head[c] = queue[{slot, COLUMN_W'(c)}];
    end
    for (int k = 0; k < int'(POPS); k++) begin
      front[k]       = column_head[head[COLUMN_W-1:0]+COLUMN_W'(k)];
      front_valid[k] = filled > (PTR_W + 1)'(k);
    end
  end

  // A macro takes pushes only with room for a whole lane set, so the split needs no count
  assign room_o = used <= (PTR_W + 1)'(DEPTH - PUSHES);
  assign pushes = (PTR_W + 1)'($countones(push_i));

  // Intake register
  logic   [PUSHES-1:0]               stage_valid;
  entry_t [PUSHES-1:0]               stage_entry;
  logic   [PUSHES-1:0][COLUMN_W-1:0] stage_offset;
  logic   [   PTR_W:0]               stage_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_count <= '0;
    end else begin
      stage_valid <= push_i;
      stage_count <= pushes;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(PUSHES); lane++) begin
      stage_entry[lane]  <= '{sc: push_sc_i, row: push_row_i[lane], bit_index: push_bit_i[lane]};
      stage_offset[lane] <= COLUMN_W'($countones(push_i & ((PUSHES'(1) << lane) - 1'b1)));
    end
  end

  // Staged flips land in lane order behind the tail. Entry i is written only from column
  // i mod PUSHES, so the lanes are steered to the columns once and every entry sees one source.
  logic   [PUSHES-1:0]            column_valid;
  entry_t [PUSHES-1:0]            column_entry;
  logic   [PUSHES-1:0][PTR_W-1:0] column_pos;

  always_comb begin
    column_valid = '0;
    column_entry = '0;
    column_pos   = '0;
    for (int lane = 0; lane < int'(PUSHES); lane++) begin
      logic [PTR_W-1:0] pos;
      pos = tail + PTR_W'(stage_offset[lane]);
      for (int c = 0; c < int'(PUSHES); c++) begin
        if (stage_valid[lane] && pos[COLUMN_W-1:0] == COLUMN_W'(c)) begin
          column_valid[c] = 1'b1;
          column_entry[c] |= stage_entry[lane];
          column_pos[c] |= pos;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(DEPTH); i++) begin
      if (column_valid[i%PUSHES]
          && column_pos[i%PUSHES][PTR_W-1:COLUMN_W] == (PTR_W - COLUMN_W)'(i / PUSHES)) begin
        queue[i] <= column_entry[i%PUSHES];
      end
    end
  end

  // Combining
  logic             gather_valid;
  logic             gather_sc;
  logic [ROW_W-1:0] gather_row;
  logic [WIDTH-1:0] gather_mask;
  logic             gather_load;
  logic             queue_ready;
  logic             same_row;
  logic             issue_ready;
  logic             issue;
  logic             take_busy;
  logic             take_free;
  logic             take;
  logic [ POPS-1:0] run_next;
  logic [ POPS-1:0] run;
  logic [  PTR_W:0] run_pops;
  logic [  PTR_W:0] run_sc_pops;
  logic [WIDTH-1:0] run_mask;
  logic [  PTR_W:0] pops_busy;
  logic [  PTR_W:0] pops_free;
  logic [  PTR_W:0] sc_pops_busy;
  logic [  PTR_W:0] sc_pops_free;

  assign queue_ready = filled != '0;
  assign same_row = gather_valid && queue_ready && front[0].row == gather_row;

  // In-flight access
  rmw_state_e             state;
  logic                   flight_sc;
  logic       [ROW_W-1:0] flight_row;
  logic       [WIDTH-1:0] flight_mask;
  logic       [WIDTH-1:0] hold;
  logic       [WIDTH-1:0] modified;

  assign issue_ready = state == RMW_IDLE && gather_valid && !same_row;
  assign issue = issue_ready && free_i;
  assign modified = rdata_i ^ flight_mask;

  // The head run is always matched against the front row. When the gather holds a row and
  // the front matches it the two rows agree, and when they differ the run is taken only on
  // an issue.
  assign take_busy = !gather_valid || same_row;
  assign take_free = take_busy || issue_ready;
  assign take = free_i ? take_free : take_busy;

  always_comb begin
    logic open;
    open        = 1'b1;
    run_pops    = '0;
    run_sc_pops = '0;
    run_mask    = '0;
    for (int k = 0; k < int'(POPS); k++) begin
      open        = open && front_valid[k] && front[k].row == front[0].row;
      run_next[k] = open;
      run_pops    = run_pops + (PTR_W + 1)'(open);
      run_sc_pops = run_sc_pops + (PTR_W + 1)'(open && front[k].sc);
      run_mask    = run_mask ^ bit_select(open, front[k].bit_index);
    end
  end

  assign run          = take ? run_next : '0;
  assign pops_busy    = take_busy ? run_pops : '0;
  assign pops_free    = take_free ? run_pops : '0;
  assign sc_pops_busy = take_busy ? run_sc_pops : '0;
  assign sc_pops_free = take_free ? run_sc_pops : '0;
  assign pops         = free_i ? pops_free : pops_busy;

  // Room and idle count a flip from the intake register on, the pops only once it is
  // written. The free signal of the macro comes late from the arrival and departure of
  // the window, so each count is formed for both of its values and free_i only picks one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head    <= '0;
      tail    <= '0;
      used    <= '0;
      filled  <= '0;
      sc_used <= '0;
    end else begin
      tail <= tail + PTR_W'(stage_count);
      head <= free_i ? head + PTR_W'(pops_free) : head + PTR_W'(pops_busy);
      used <= free_i ? used + pushes - pops_free : used + pushes - pops_busy;
      filled <= free_i ? filled + stage_count - pops_free : filled + stage_count - pops_busy;
      sc_used <= free_i ? sc_used + (push_sc_i ? pushes : '0) - sc_pops_free
          : sc_used + (push_sc_i ? pushes : '0) - sc_pops_busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
      gather_row   <= '0;
      gather_sc    <= 1'b0;
    end else if (run[0]) begin
      gather_valid <= 1'b1;
      gather_row   <= front[0].row;
      gather_sc    <= (same_row && gather_sc) || run_sc_pops != '0;
    end else if (issue) begin
      gather_valid <= 1'b0;
    end
  end

  // The row compare and the free signal are the last selects of the mask. A mask loaded
  // from an empty queue is zero and is never used, because the gather is then not valid.
  assign gather_load = !gather_valid || (state == RMW_IDLE && free_i);

  always_ff @(posedge clk) begin
    if (same_row) begin
      gather_mask <= gather_mask ^ run_mask;
    end else if (gather_load) begin
      gather_mask <= run_mask;
    end
  end

  // Flips taken into each mask, cancelled pairs included. The count is kept one cycle
  // behind the mask to keep it off the row compare, and gather_flips adds the last step.
  logic               flips_step;
  logic               flips_keep;
  // A run pops at most POPS entries, so with a queue far deeper than the word is wide the
  // high bits of the pop count are never read
  // verilator lint_off UNUSEDSIGNAL
  logic [    PTR_W:0] flips_added;
  // verilator lint_on UNUSEDSIGNAL
  logic [FLIPS_W-1:0] flips_sum;
  logic [FLIPS_W-1:0] gather_flips;
  logic [FLIPS_W-1:0] flight_flips;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flips_step <= 1'b0;
    end else begin
      flips_step <= run[0];
    end
  end

  always_ff @(posedge clk) begin
    flips_keep  <= same_row;
    flips_added <= run_pops;
    flips_sum   <= gather_flips;
  end

  assign gather_flips = flips_step ? (flips_keep ? flips_sum : '0) + FLIPS_W'(flips_added)
      : flips_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= RMW_IDLE;
      flight_row <= '0;
      flight_sc  <= 1'b0;
    end else begin
      case (state)
        RMW_IDLE: begin
          flight_row <= gather_row;
          flight_sc  <= gather_sc;
          if (issue) begin
            state <= RMW_READ;
          end
        end
        RMW_READ: begin
          state <= free_i ? RMW_IDLE : RMW_HOLD;
        end
        RMW_HOLD: begin
          if (free_i) begin
            state <= RMW_IDLE;
          end
        end
        default: state <= RMW_IDLE;
      endcase
    end
  end

  // The flight registers follow the gather until the issue, so that the late issue
  // enables none of them
  always_ff @(posedge clk) begin
    if (state == RMW_IDLE && gather_valid) begin
      flight_mask  <= gather_mask;
      flight_flips <= gather_flips;
    end
    if (state == RMW_READ) begin
      hold <= modified;
    end
  end

  // Macro request
  always_comb begin
    ce_o    = 1'b0;
    we_o    = 1'b0;
    addr_o  = gather_row;
    wdata_o = hold;
    case (state)
      RMW_IDLE: begin
        ce_o = issue;
      end
      RMW_READ: begin
        ce_o    = free_i;
        we_o    = 1'b1;
        addr_o  = flight_row;
        wdata_o = modified;
      end
      RMW_HOLD: begin
        ce_o   = free_i;
        we_o   = 1'b1;
        addr_o = flight_row;
      end
      default: begin
        ce_o = 1'b0;
      end
    endcase
  end

  // Old-value counts, in two steps after the read
  logic [  LANES-1:0][LANE_COUNT_W-1:0] lane_ones;
  logic [  LANES-1:0][LANE_COUNT_W-1:0] lane_zeros;
  logic                                 lanes_valid;
  logic [FLIPS_W-1:0]                   lane_flips;
  logic [FLIPS_W-1:0]                   counted_flips;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid   <= 1'b0;
      ones_o        <= '0;
      zeros_o       <= '0;
      counted_flips <= '0;
      pairs_o       <= '0;
    end else begin
      lanes_valid <= state == RMW_READ;
      if (lanes_valid) begin
        ones_o        <= sum_lanes(lane_ones);
        zeros_o       <= sum_lanes(lane_zeros);
        counted_flips <= lane_flips;
      end else begin
        ones_o        <= '0;
        zeros_o       <= '0;
        counted_flips <= '0;
      end
      pairs_o <= COUNT_W'((counted_flips - FLIPS_W'(ones_o) - FLIPS_W'(zeros_o)) >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (state == RMW_READ) begin
      lane_flips <= flight_flips;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ones[lane] <= LANE_COUNT_W'($countones(
          rdata_i[lane*LANE_BITS+:LANE_BITS] & flight_mask[lane*LANE_BITS+:LANE_BITS]
      ));
      lane_zeros[lane] <= LANE_COUNT_W'($countones(
          ~rdata_i[lane*LANE_BITS+:LANE_BITS] & flight_mask[lane*LANE_BITS+:LANE_BITS]
      ));
    end
  end

  // One-hot bit in two decode levels, with the enable on the narrow upper one
  function automatic logic [WIDTH-1:0] bit_select(logic enable, logic [BIT_W-1:0] index);
    logic [HIGH_SIZE-1:0] high;
    logic [ LOW_SIZE-1:0] low;
    logic [    WIDTH-1:0] select;
    high = enable ? HIGH_SIZE'(1) << index[BIT_W-1:LOW_W] : '0;
    low  = LOW_SIZE'(1) << index[LOW_W-1:0];
    for (int b = 0; b < int'(WIDTH); b++) begin
      select[b] = high[b/LOW_SIZE] && low[b%LOW_SIZE];
    end
    return select;
  endfunction

  function automatic logic [COUNT_W-1:0] sum_lanes(logic [LANES-1:0][LANE_COUNT_W-1:0] counts);
    logic [COUNT_W-1:0] total;
    logic [COUNT_W-1:0] count;
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count                   = '0;
      count[LANE_COUNT_W-1:0] = counts[lane];
      total                   = total + count;
    end
    return total;
  endfunction

  assign sc_idle_o = sc_used == '0 && !(gather_valid && gather_sc)
      && !(state != RMW_IDLE && flight_sc);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pushes != '0 |-> room_o);

  a_sc_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sc_used <= used);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pops <= filled);

  a_staged_counted :
  assert property (@(posedge clk) disable iff (!rst_n) used == filled + stage_count);

  // Two staged lanes never share a column
  logic column_clash;

  always_comb begin
    column_clash = 1'b0;
    for (int c = 0; c < int'(PUSHES); c++) begin
      logic [PTR_W:0] hits;
      hits = '0;
      for (int lane = 0; lane < int'(PUSHES); lane++) begin
        hits = hits + (PTR_W + 1)'(stage_valid[lane]
            && COLUMN_W'(tail + PTR_W'(stage_offset[lane])) == COLUMN_W'(c));
      end
      column_clash = column_clash || hits > 1;
    end
  end

  a_one_lane_per_column :
  assert property (@(posedge clk) disable iff (!rst_n) !column_clash);

  a_run_is_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (run & (run + 1'b1)) == '0);

  // A mask never takes so many flips that its count or the cancelled pairs wrap
  a_flips_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      run[0] |-> 32'(same_row ? gather_flips : '0) + 32'(run_pops) < 2 ** FLIPS_W);

  // The delayed count holds every flip of the mask when the mask is issued
  logic [31:0] mask_flips;

  always_ff @(posedge clk) begin
    if (run[0]) begin
      mask_flips <= (same_row ? mask_flips : '0) + 32'(run_pops);
    end
  end

  a_flips_complete :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> 32'(gather_flips) == mask_flips);

  a_cancelled_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(counted_flips) >= 32'(ones_o) + 32'(zeros_o)
      && (32'(counted_flips) - 32'(ones_o) - 32'(zeros_o)) % 2 == 0);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> state == RMW_IDLE);

  // A word must not be read out or overwritten while flips to it are pending
  logic access_hazard;

  always_comb begin
    access_hazard = 1'b0;
    if (access_i) begin
      if (gather_valid && gather_row == access_row_i) begin
        access_hazard = 1'b1;
      end
      if (state != RMW_IDLE && flight_row == access_row_i) begin
        access_hazard = 1'b1;
      end
      for (int i = 0; i < DEPTH; i++) begin
        if ((PTR_W + 1)'((PTR_W'(i) - head) & PTR_W'(DEPTH - 1)) < filled
            && queue[i].row == access_row_i) begin
          access_hazard = 1'b1;
        end
      end
      for (int lane = 0; lane < int'(PUSHES); lane++) begin
        if (stage_valid[lane] && stage_entry[lane].row == access_row_i) begin
          access_hazard = 1'b1;
        end
      end
    end
  end

  a_no_flip_after_departure :
  assert property (@(posedge clk) disable iff (!rst_n) !access_hazard);

  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("flip queue depth must be a power of two");
    assert (DEPTH > PUSHES && POPS <= PUSHES)
    else $error("flip queue too shallow for its ports");
    assert (WIDTH == (1 << BIT_W))
    else $error("macro width must be a power of two");
    assert (PUSHES == (1 << COLUMN_W))
    else $error("flip queue lanes must be a power of two");
  end
`endif

endmodule
