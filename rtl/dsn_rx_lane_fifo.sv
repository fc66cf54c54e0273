// Lane FIFO of the deskew unit. The bulk of it is one single-port RAM that holds two lane
// words a row and takes writes and reads on alternate cycles. A tail queue of flops pairs
// the incoming words for it and a head queue of flops is read from. While the RAM and the
// tail are empty a word goes straight to the head, so the oldest word held is always at the
// head one cycle after it was pushed, whatever the fill, and the lane's delay stays fixed.
module dsn_rx_lane_fifo
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type lane_word_t = dsn_fec_pkg::lane_word_t,
    localparam int unsigned HEAD_DEPTH = 4,
    localparam int unsigned TAIL_DEPTH = 4,
    localparam int unsigned ROWS = (CFG.skew_limit < 2) ? 2 : 1 << $clog2(CFG.skew_limit),
    localparam int unsigned CAPACITY = 2 * ROWS + HEAD_DEPTH + TAIL_DEPTH,
    localparam int unsigned LEVEL_W = $clog2(CAPACITY + 1)
) (
    input  logic                     clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                     flush_i,
    // pushed when valid
    input  lane_word_t               word_i,
    input  logic                     pop_i,
    output lane_word_t               head_o,
    output logic       [LEVEL_W-1:0] level_o
);

  localparam int unsigned LANE_BITS = CFG.word_width / CFG.line_lanes;
  localparam int unsigned POS_W = $clog2(frame_words(CFG));
  localparam int unsigned ENTRY_W = LANE_BITS + POS_W;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned ROW_COUNT_W = $clog2(ROWS + 1);
  localparam int unsigned HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned TAIL_PTR_W = $clog2(TAIL_DEPTH);
  localparam int unsigned TAIL_COUNT_W = $clog2(TAIL_DEPTH + 1);

  typedef struct packed {
    logic [LANE_BITS-1:0] data;
    logic [POS_W-1:0]     position;
  } entry_t;

  entry_t incoming;
  logic   push;
  logic   pop;

  assign incoming.data     = word_i.data;
  assign incoming.position = word_i.position;
  assign push              = word_i.valid;
  assign pop               = pop_i && head_o.valid;

  // Queue state
  entry_t                    head_queue     [HEAD_DEPTH];
  logic   [  HEAD_PTR_W-1:0] head_read;
  logic   [  HEAD_PTR_W-1:0] head_write;
  logic   [HEAD_COUNT_W-1:0] head_count;
  entry_t                    tail_queue     [TAIL_DEPTH];
  logic   [  TAIL_PTR_W-1:0] tail_read;
  logic   [  TAIL_PTR_W-1:0] tail_write;
  logic   [TAIL_COUNT_W-1:0] tail_count;
  logic   [  ROW_ADDR_W-1:0] row_read;
  logic   [  ROW_ADDR_W-1:0] row_write;
  logic   [ ROW_COUNT_W-1:0] row_count;
  logic                      write_slot;
  logic                      read_back;
  logic   [     LEVEL_W-1:0] level;

  // Routing of this cycle
  logic                      head_room;
  logic                      back_empty;
  logic                      direct;
  logic                      to_tail;
  logic                      move_ok;
  logic                      tail_move;
  logic                      row_store;
  logic                      row_fetch;
  entry_t                    tail_first;
  entry_t                    tail_second;
  entry_t                    fetched_first;
  entry_t                    fetched_second;

  assign head_room = 32'(head_count) < HEAD_DEPTH;
  assign back_empty = (row_count == '0) && !read_back;
  assign direct = push && back_empty && (tail_count == '0) && head_room;
  assign to_tail = push && !direct;
  // The tail moves into the head while the RAM path is empty, which keeps the order, and
  // goes to the RAM on a write slot once it holds three words, which keeps it short
  assign move_ok = back_empty && (tail_count != '0) && head_room;
  assign row_store = write_slot && (32'(row_count) < ROWS)
      && ((32'(tail_count) >= 3) || ((32'(tail_count) >= 2) && !move_ok));
  assign tail_move = move_ok && !row_store;
  // A pop in this cycle makes room for the fetched pair, which lands a cycle later. Counting
  // it keeps the head from running dry between read slots.
  assign row_fetch = !write_slot && (row_count != '0)
      && (32'(head_count) + 2 <= HEAD_DEPTH + 32'(pop));
  assign tail_first = tail_queue[tail_read];
  assign tail_second = tail_queue[tail_read+1'b1];

  // RAM rows, data and positions side by side in two arrays
  logic [2*LANE_BITS-1:0] row_data_write;
  logic [2*LANE_BITS-1:0] row_data_read;
  logic [    2*POS_W-1:0] row_position_write;
  logic [    2*POS_W-1:0] row_position_read;
  logic [ ROW_ADDR_W-1:0] row_addr;

  assign row_data_write     = {tail_second.data, tail_first.data};
  assign row_position_write = {tail_second.position, tail_first.position};
  assign row_addr           = row_store ? row_write : row_read;

  dsn_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(2 * LANE_BITS)
  ) u_data_ram (
      .clk    (clk),
      .ce_i   (row_store || row_fetch),
      .we_i   (row_store),
      .addr_i (row_addr),
      .wdata_i(row_data_write),
      .rdata_o(row_data_read)
  );

  dsn_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(2 * POS_W)
  ) u_position_ram (
      .clk    (clk),
      .ce_i   (row_store || row_fetch),
      .we_i   (row_store),
      .addr_i (row_addr),
      .wdata_i(row_position_write),
      .rdata_o(row_position_read)
  );

  assign fetched_first.data      = row_data_read[LANE_BITS-1:0];
  assign fetched_first.position  = row_position_read[POS_W-1:0];
  assign fetched_second.data     = row_data_read[2*LANE_BITS-1:LANE_BITS];
  assign fetched_second.position = row_position_read[2*POS_W-1:POS_W];

  // Pointers and counts
  logic [HEAD_COUNT_W-1:0] head_pushes;
  logic [TAIL_COUNT_W-1:0] tail_pops;

  always_comb begin
    head_pushes = '0;
    if (read_back) begin
      head_pushes = HEAD_COUNT_W'(2);
    end else if (direct || tail_move) begin
      head_pushes = HEAD_COUNT_W'(1);
    end
    tail_pops = '0;
    if (row_store) begin
      tail_pops = TAIL_COUNT_W'(2);
    end else if (tail_move) begin
      tail_pops = TAIL_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_read  <= '0;
      head_write <= '0;
      head_count <= '0;
      tail_read  <= '0;
      tail_write <= '0;
      tail_count <= '0;
      row_read   <= '0;
      row_write  <= '0;
      row_count  <= '0;
      write_slot <= 1'b1;
      read_back  <= 1'b0;
      level      <= '0;
    end else begin
      write_slot <= !write_slot;
      if (flush_i) begin
        head_read  <= '0;
        head_write <= '0;
        head_count <= '0;
        tail_read  <= '0;
        tail_write <= '0;
        tail_count <= '0;
        row_read   <= '0;
        row_write  <= '0;
        row_count  <= '0;
        read_back  <= 1'b0;
        level      <= '0;
      end else begin
        head_read  <= head_read + HEAD_PTR_W'(pop);
        head_write <= head_write + HEAD_PTR_W'(head_pushes);
        head_count <= head_count + head_pushes - HEAD_COUNT_W'(pop);
        tail_read  <= tail_read + TAIL_PTR_W'(tail_pops);
        tail_write <= tail_write + TAIL_PTR_W'(to_tail);
        tail_count <= tail_count + TAIL_COUNT_W'(to_tail) - tail_pops;
        if (row_fetch) begin
          row_read <= row_read + 1'b1;
        end
        if (row_store) begin
          row_write <= row_write + 1'b1;
        end
        row_count <= row_count + ROW_COUNT_W'(row_store) - ROW_COUNT_W'(row_fetch);
        read_back <= row_fetch;
        level     <= level + LEVEL_W'(push) - LEVEL_W'(pop);
      end
    end
  end

  // Queue contents
  always_ff @(posedge clk) begin
    if (read_back) begin
      head_queue[head_write]      <= fetched_first;
      head_queue[head_write+1'b1] <= fetched_second;
    end else if (direct) begin
      head_queue[head_write] <= incoming;
    end else if (tail_move) begin
      head_queue[head_write] <= tail_first;
    end
    if (to_tail) begin
      tail_queue[tail_write] <= incoming;
    end
  end

  assign head_o.valid    = head_count != '0;
  assign head_o.data     = head_queue[head_read].data;
  assign head_o.position = head_queue[head_read].position;
  assign level_o         = level;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(lane_word_t) == 1 + ENTRY_W)
    else $error("lane word type does not match the configuration");
  end

  // Words held, counted part by part
  logic [LEVEL_W:0] parts;

  assign parts = (LEVEL_W + 1)'(head_count) + (LEVEL_W + 1)'(tail_count)
      + (LEVEL_W + 1)'(2 * row_count) + (LEVEL_W + 1)'(2 * read_back);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !flush_i && push |-> 32'(level) - 32'(pop) < CAPACITY);

  a_tail_room :
  assert property (@(posedge clk) disable iff (!rst_n) to_tail |-> 32'(tail_count) < TAIL_DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> head_o.valid);

  a_level_sums :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(parts) == 32'(level));

  // The oldest word is at the head whenever one is held, which keeps the delay fixed
  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) level != '0 |-> head_o.valid);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({read_back, direct, tail_move}));

  // Words leave in the order they came: the position steps by one from pop to pop as
  // long as it stepped by one from push to push
  logic             pushed_in_order;
  logic             pushed_any;
  logic [POS_W-1:0] last_pushed;
  logic             popped_any;
  logic [POS_W-1:0] last_popped;

  function automatic logic [POS_W-1:0] next_position(logic [POS_W-1:0] position);
    return (32'(position) == frame_words(CFG) - 1) ? '0 : position + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_in_order <= 1'b1;
      pushed_any      <= 1'b0;
      last_pushed     <= '0;
      popped_any      <= 1'b0;
      last_popped     <= '0;
    end else if (flush_i) begin
      pushed_in_order <= 1'b1;
      pushed_any      <= 1'b0;
      popped_any      <= 1'b0;
    end else begin
      if (push) begin
        pushed_any  <= 1'b1;
        last_pushed <= word_i.position;
        if (pushed_any && word_i.position != next_position(last_pushed)) begin
          pushed_in_order <= 1'b0;
        end
      end
      if (pop) begin
        popped_any  <= 1'b1;
        last_popped <= head_o.position;
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop && popped_any && pushed_in_order |-> head_o.position == next_position(
      last_popped
  ));
`endif

endmodule
