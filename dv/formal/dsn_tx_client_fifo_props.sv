// Transmit client FIFO with its order, room and progress properties.
// Pushed words carry their sequence number, which is enough because the FIFO never looks at
// the data, so every pop must return the next number in turn.
module dsn_tx_client_fifo_props #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PREFETCH = 4,
    parameter int unsigned HEAD_BOUND = 8
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid_i,
    input logic [dsn_fec_pkg::WORD_W-1:0] push_data_i,
    input logic pop_i
);

  import dsn_fec_pkg::*;

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned WAIT_W = $clog2(HEAD_BOUND + 1);

  logic               push_ready;
  logic               head_valid;
  logic [ WORD_W-1:0] head_data;
  logic [LEVEL_W-1:0] settled_level;

  dsn_tx_client_fifo #(
      .DEPTH   (DEPTH),
      .PREFETCH(PREFETCH)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_i       (pop_i),
      .head_valid_o(head_valid),
      .head_data_o (head_data),
      .settled_o   (settled_level)
  );

  // Sequence numbers in and out
  logic             push;
  logic             pop;
  logic [SEQ_W-1:0] push_count;
  logic [SEQ_W-1:0] pop_count;
  logic [SEQ_W-1:0] held;
  logic             out_of_reset;

  assign push = push_valid_i && push_ready;
  assign pop  = pop_i && head_valid;
  assign held = push_count - pop_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count   <= '0;
      pop_count    <= '0;
      out_of_reset <= 1'b0;
    end else begin
      push_count   <= push_count + SEQ_W'(push);
      pop_count    <= pop_count + SEQ_W'(pop);
      out_of_reset <= 1'b1;
    end
  end

  // Cycles that a held word has waited with no head, saturating
  logic [WAIT_W-1:0] head_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait <= '0;
    end else if (held == '0 || head_valid) begin
      head_wait <= '0;
    end else if (head_wait < WAIT_W'(HEAD_BOUND)) begin
      head_wait <= head_wait + 1'b1;
    end
  end

  logic order_ok;
  logic room_ok;
  logic head_ok;
  logic progress_ok;
  logic settled_ok;

  assign order_ok = head_data == WORD_W'(pop_count);
  assign room_ok = push_ready == (32'(held) < DEPTH);
  assign head_ok = !head_valid || held != '0;
  assign progress_ok = head_wait < WAIT_W'(HEAD_BOUND);
  assign settled_ok = 32'(settled_level) <= 32'(held);

`ifdef FORMAL
  // Immediate forms for the proof, which starts in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (push_data_i == WORD_W'(push_count));
    if (pop_i) begin
      assume (head_valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (head_valid) begin
        order_p : assert (order_ok);
      end
      head_only_when_held_p : assert (head_ok);
      progress_p : assert (progress_ok);
      settled_p : assert (settled_ok);
      if (out_of_reset) begin
        room_p : assert (room_ok);
      end
    end else begin
      ready_in_reset_p : assert (!push_ready);
    end
  end
`else
  // Concurrent forms for simulation
  default clocking @(posedge clk);
  endclocking

  order_a :
  assert property (disable iff (!rst_n) head_valid |-> head_data == WORD_W'(pop_count));

  head_only_when_held_a :
  assert property (disable iff (!rst_n) head_valid |-> held != '0);

  progress_a :
  assert property (disable iff (!rst_n) held != '0 |-> ##[0:HEAD_BOUND-1] head_valid);

  settled_a :
  assert property (disable iff (!rst_n) 32'(settled_level) <= 32'(held));

  room_a :
  assert property (disable iff (!rst_n) out_of_reset |-> push_ready == (32'(held) < DEPTH));

  ready_in_reset_a :
  assert property (!rst_n |-> !push_ready);
`endif

endmodule
