// Lane FIFO at a small size with its order, room and head properties. Pushed words carry
// their sequence number, so every pop must return the next number in turn.
module dsn_rx_lane_fifo_props (
    input logic clk,
    input logic rst_n,
    input logic flush_i,
    input logic push_i,
    input logic pop_i
);

  import dsn_fec_pkg::*;

  // Lane words of 8 bits and a skew limit of 2 words, so two RAM rows
  localparam dsn_cfg_t CFG = '{
      block_size: 56,
      field_degree: 5,
      t: 2,
      lanes: 4,
      word_width: 32,
      frame_rows: 4,
      row_slots: 1,
      mf_frames: 8,
      word_gap: 1,
      line_lanes: 4,
      skew_limit: 2,
      rs_enable: 1'b0,
      err_ins_enable: 1'b0
  };
  localparam int unsigned LANE_BITS = 8;
  localparam int unsigned POS_W = 3;
  localparam int unsigned CAPACITY = 2 * 2 + 4 + 4;
  localparam int unsigned LEVEL_W = $clog2(CAPACITY + 1);
  localparam int unsigned SEQ_W = 5;

  typedef struct packed {
    logic                 valid;
    logic [LANE_BITS-1:0] data;
    logic [POS_W-1:0]     position;
  } small_word_t;

  small_word_t               word;
  small_word_t               head;
  logic        [LEVEL_W-1:0] level;
  logic        [  SEQ_W-1:0] push_count;
  logic        [  SEQ_W-1:0] pop_count;
  logic        [  SEQ_W-1:0] held;
  logic                      pop;

  assign word.valid    = push_i;
  assign word.data     = LANE_BITS'(push_count);
  assign word.position = POS_W'(push_count);
  assign pop           = pop_i && head.valid;
  assign held          = push_count - pop_count;

  dsn_rx_lane_fifo #(
      .CFG(CFG),
      .lane_word_t(small_word_t)
  ) u_lane_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .word_i (word),
      .pop_i  (pop_i),
      .head_o (head),
      .level_o(level)
  );

  // A flush empties the FIFO, so the pop count catches up with the push count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count <= '0;
      pop_count  <= '0;
    end else if (flush_i) begin
      push_count <= push_count;
      pop_count  <= push_count;
    end else begin
      push_count <= push_count + SEQ_W'(push_i);
      pop_count  <= pop_count + SEQ_W'(pop);
    end
  end

  logic order_ok;
  logic level_ok;
  logic head_ok;

  assign order_ok = !head.valid || (head.data == LANE_BITS'(pop_count)
      && head.position == POS_W'(pop_count));
  assign level_ok = 32'(level) == 32'(held);
  assign head_ok = head.valid == (level != '0);

`ifdef FORMAL
  // Immediate forms for the proof, which starts in reset. Pushes stop short of the
  // capacity, which the reassembly's skew check keeps them to.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (push_i && !flush_i) begin
      assume (32'(level) - 32'(pop) < CAPACITY);
    end
  end

  always_comb begin
    if (rst_n) begin
      order_p : assert (order_ok);
      level_p : assert (level_ok);
      head_p : assert (head_ok);
      full_cover : cover (32'(level) == CAPACITY);
      ram_cover : cover (u_lane_fifo.row_count == 2'd2);
    end
  end
`else
  // Concurrent forms for simulation
  default clocking @(posedge clk);
  endclocking

  order_a :
  assert property (disable iff (!rst_n) order_ok);

  level_a :
  assert property (disable iff (!rst_n) level_ok);

  head_a :
  assert property (disable iff (!rst_n) head_ok);
`endif

endmodule
