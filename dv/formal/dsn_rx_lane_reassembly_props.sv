// Lane FIFOs and reassembly at a small size, with their join, order and no-loss properties.
// Each lane word carries its lane's sequence number in its low half, so a pop that skips,
// repeats or reorders a word shows up as a wrong number. Outside the marker words the high
// half holds the lane's logical number, so a quarter put in the wrong place shows too. The
// MFAS copy in a marker word is one bit, which is all the agreement rule needs.
module dsn_rx_lane_reassembly_props (
    input logic            clk,
    input logic            rst_n,
    input logic [3:0]      valid_i,
    input logic [3:0]      in_frame_i,
    input logic [3:0]      slip_i,
    input logic [3:0][1:0] logical_i,
    input logic [3:0][2:0] jump_i,
    input logic [3:0]      high_i
);

  import dsn_fec_pkg::*;

  // Lane words of 8 bits, a lane frame of 5 words and a skew limit of 1 word. The row
  // marks fall on lane words 0 to 3 of logical lanes 0 to 3.
  localparam dsn_cfg_t CFG = '{
      block_size: 40,
      field_degree: 5,
      t: 2,
      lanes: 4,
      word_width: 32,
      frame_rows: 4,
      row_slots: 1,
      mf_frames: 8,
      word_gap: 1,
      line_lanes: 4,
      skew_limit: 1,
      rs_enable: 1'b0,
      err_ins_enable: 1'b0
  };
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_BITS = 8;
  localparam int unsigned LANE_FRAME = 5;
  localparam int unsigned POS_W = 3;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned ROWS = 2;
  localparam int unsigned CAPACITY = 2 * ROWS + 4 + 4;
  localparam int unsigned LEVEL_W = $clog2(CAPACITY + 1);

  typedef struct packed {
    logic                 valid;
    logic [LANE_BITS-1:0] data;
    logic [POS_W-1:0]     position;
  } small_word_t;

  typedef struct packed {
    logic       in_frame;
    logic       lof;
    logic [1:0] logical;
    logic       slip;
    logic       mfas_valid;
    logic [7:0] mfas;
  } small_status_t;

  function automatic logic [POS_W-1:0] next_position(logic [POS_W-1:0] value);
    return (32'(value) >= LANE_FRAME - 1) ? '0 : value + 1'b1;
  endfunction

  function automatic logic is_mark(logic [POS_W-1:0] value);
    return value < 3'd4;
  endfunction

  // Lane aligner stand-ins. The logical lane changes only out of frame or with a slip, and
  // after either the next word may take any position. Otherwise positions step by one.
  small_word_t   [LANES-1:0]            lane_word;
  small_status_t [LANES-1:0]            lane_status;
  logic          [LANES-1:0]            need_jump;
  logic          [LANES-1:0][POS_W-1:0] last_position;
  logic          [LANES-1:0][SEQ_W-1:0] sequence_count;
  logic          [LANES-1:0][      1:0] held_logical;
  logic          [LANES-1:0][POS_W-1:0] position;
  logic          [LANES-1:0][      1:0] logical;
  logic          [LANES-1:0]            fresh;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      fresh[lane] = need_jump[lane] || !in_frame_i[lane] || slip_i[lane];
      logical[lane] = (!in_frame_i[lane] || slip_i[lane]) ? logical_i[lane] : held_logical[lane];
      position[lane] = fresh[lane] ? ((32'(jump_i[lane]) >= LANE_FRAME) ? 3'd0 : jump_i[lane])
          : next_position(last_position[lane]);
      lane_word[lane].valid = valid_i[lane];
      lane_word[lane].position = position[lane];
      lane_word[lane].data = {
        is_mark(position[lane]) ? {3'b000, high_i[lane]} : {2'b01, logical[lane]},
        sequence_count[lane]
      };
      lane_status[lane] = '0;
      lane_status[lane].in_frame = in_frame_i[lane];
      lane_status[lane].lof = !in_frame_i[lane];
      lane_status[lane].logical = logical[lane];
      lane_status[lane].slip = slip_i[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_jump      <= '1;
      last_position  <= '0;
      sequence_count <= '0;
      held_logical   <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        need_jump[lane]    <= fresh[lane] && !valid_i[lane];
        held_logical[lane] <= logical[lane];
        if (valid_i[lane]) begin
          last_position[lane]  <= position[lane];
          sequence_count[lane] <= sequence_count[lane] + 1'b1;
        end
      end
    end
  end

  // Units under proof
  small_word_t [LANES-1:0]              push;
  small_word_t [LANES-1:0]              head;
  logic        [LANES-1:0][LEVEL_W-1:0] level;
  logic                                 flush;
  logic                                 pop;
  logic                                 word_valid;
  logic        [     31:0]              word_data;
  logic                                 force_oof;
  deskew_t                              status;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fifo
    dsn_rx_lane_fifo #(
        .CFG(CFG),
        .lane_word_t(small_word_t)
    ) u_lane_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .flush_i(flush),
        .word_i (push[lane]),
        .pop_i  (pop),
        .head_o (head[lane]),
        .level_o(level[lane])
    );
  end

  dsn_rx_lane_reassembly #(
      .CFG(CFG),
      .lane_word_t(small_word_t),
      .lane_status_t(small_status_t),
      .deskew_t(deskew_t),
      .LEVEL_W(LEVEL_W)
  ) u_reassembly (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (1'b1),
      .lane_word_i  (lane_word),
      .lane_status_i(lane_status),
      .push_o       (push),
      .flush_o      (flush),
      .head_i       (head),
      .level_i      (level),
      .pop_o        (pop),
      .word_valid_o (word_valid),
      .word_data_o  (word_data),
      .force_oof_o  (force_oof),
      .status_o     (status)
  );

  // Reference state: what each FIFO must give next, and the last word out
  logic [LANES-1:0]            pushed_any;
  logic [LANES-1:0][SEQ_W-1:0] next_pop;
  logic                        same_read;
  logic                        last_read_same;
  logic [POS_W-1:0]            last_read_position;
  logic                        in_run;
  logic [LANES-1:0][SEQ_W-1:0] last_out;
  logic [POS_W-1:0]            last_out_position;
  logic [LANES-1:0]            fifo_order_ok;
  logic [LANES-1:0]            head_ready_ok;
  logic [LANES-1:0]            room_ok;
  logic [LANES-1:0]            quarter_ok;
  logic [LANES-1:0]            step_ok;
  logic                        join_ok;
  logic                        position_ok;

  always_comb begin
    same_read = 1'b1;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (head[lane].position != head[0].position) begin
        same_read = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_any         <= '0;
      next_pop           <= '0;
      last_read_same     <= 1'b0;
      last_read_position <= '0;
      in_run             <= 1'b0;
      last_out           <= '0;
      last_out_position  <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (flush) begin
          pushed_any[lane] <= 1'b0;
        end else begin
          if (push[lane].valid && !pushed_any[lane]) begin
            pushed_any[lane] <= 1'b1;
            next_pop[lane]   <= push[lane].data[SEQ_W-1:0] + SEQ_W'(pop && head[lane].valid);
          end else if (pop) begin
            next_pop[lane] <= next_pop[lane] + 1'b1;
          end
        end
      end
      last_read_same     <= pop && same_read;
      last_read_position <= head[0].position;
      if (word_valid) begin
        in_run            <= 1'b1;
        last_out_position <= last_read_position;
        for (int lane = 0; lane < int'(LANES); lane++) begin
          last_out[lane] <= word_data[lane*LANE_BITS+:SEQ_W];
        end
      end
      if (force_oof) begin
        in_run <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      fifo_order_ok[lane] = !(pop && head[lane].valid && pushed_any[lane])
          || head[lane].data[SEQ_W-1:0] == next_pop[lane];
      head_ready_ok[lane] = level[lane] == '0 || head[lane].valid;
      room_ok[lane] = 32'(level[lane]) <= CAPACITY;
      quarter_ok[lane] = !word_valid || is_mark(last_read_position) ||
          word_data[lane*LANE_BITS+SEQ_W+:SEQ_W] == {2'b01, 2'(lane)};
      step_ok[lane] = !(word_valid && in_run)
          || word_data[lane*LANE_BITS+:SEQ_W] == last_out[lane] + 1'b1;
    end
    join_ok = !word_valid || last_read_same;
    position_ok = !(word_valid && in_run) || last_read_position == next_position(last_out_position);
  end

`ifdef FORMAL
  // Immediate forms for the proof, which starts in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Lane numbers, start positions and MFAS copies are chosen once a trace, which keeps the
  // proof to a useful depth. The simulation run changes them freely.
  logic [3:0][1:0] first_logical;
  logic [3:0][2:0] first_jump;
  logic [3:0]      first_high;

  always_ff @(posedge clk) begin
    first_logical <= logical_i;
    first_jump    <= jump_i;
    first_high    <= high_i;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (logical_i == first_logical);
      assume (jump_i == first_jump);
      assume (high_i == first_high);
    end
  end

  always_comb begin
    if (rst_n) begin
      fifo_order_p : assert (&fifo_order_ok);
      head_ready_p : assert (&head_ready_ok);
      room_p : assert (&room_ok);
      quarter_p : assert (&quarter_ok);
      step_p : assert (&step_ok);
      join_p : assert (join_ok);
      position_p : assert (position_ok);
      output_cover : cover (word_valid && in_run);
      lost_cover : cover (status.lost);
      skew_cover : cover (status.skew_over);
    end
  end
`else
  // Concurrent forms for simulation
  default clocking @(posedge clk);
  endclocking

  fifo_order_a :
  assert property (disable iff (!rst_n) &fifo_order_ok);

  head_ready_a :
  assert property (disable iff (!rst_n) &head_ready_ok);

  room_a :
  assert property (disable iff (!rst_n) &room_ok);

  quarter_a :
  assert property (disable iff (!rst_n) &quarter_ok);

  step_a :
  assert property (disable iff (!rst_n) &step_ok);

  join_a :
  assert property (disable iff (!rst_n) join_ok);

  position_a :
  assert property (disable iff (!rst_n) position_ok);
`endif

endmodule
