// Transmit line buffer of flops. The framer reserves a place for every word it sends
// into the encoders, so words coming back always find room and the encoders never
// stall. The line sees valid only after a few words are in, and then in every cycle.
module dsn_tx_out_buffer #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LIMIT = DEPTH,
    parameter int unsigned START_FILL = 4
) (
    input  logic                           clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                           reserve_i,
    output logic                           room_o,
    input  logic                           write_i,
    input  logic [dsn_fec_pkg::WORD_W-1:0] write_data_i,
    output logic                           line_valid_o,
    input  logic                           line_ready_i,
    output logic [dsn_fec_pkg::WORD_W-1:0] line_data_o
);

  import dsn_fec_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [ WORD_W-1:0] entries   [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] reserved;
  logic               started;
  logic               pop;

  assign pop          = line_valid_o && line_ready_i;
  assign room_o       = reserved < COUNT_W'(LIMIT);
  assign line_valid_o = started && (count != '0);
  assign line_data_o  = entries[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      reserved  <= '0;
      started   <= 1'b0;
    end else begin
      if (write_i) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count    <= count + COUNT_W'(write_i) - COUNT_W'(pop);
      reserved <= reserved + COUNT_W'(reserve_i) - COUNT_W'(pop);
      if (count >= COUNT_W'(START_FILL)) begin
        started <= 1'b1;
      end
    end
  end

  // One register per entry, so synthesis keeps them as flops
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (write_i && (write_ptr == PTR_W'(unsigned'(e)))) begin
        entries[e] <= write_data_i;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W) && START_FILL < LIMIT && LIMIT <= DEPTH)
    else $error("line buffer depth must be a power of two, its limit above the start fill");
  end

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !line_valid_o);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> count < COUNT_W'(DEPTH) || pop);

  a_reserve_covers :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_i |-> room_o);

  a_count_within_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) count <= reserved);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_data_o
  ));

  // Once started the framer keeps up with the line
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> line_valid_o);
`endif

endmodule
