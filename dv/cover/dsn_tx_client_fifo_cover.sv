// Cover points of the client FIFO: full, and empty again after holding words
module dsn_tx_client_fifo_cover #(
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LEVEL_W-1:0] level,
    input logic               push_valid_i,
    input logic               push_ready_o
);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(level) == DEPTH);

  c_fifo_full_refused :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(level) == DEPTH && push_valid_i && !push_ready_o);

  c_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) level == '0 && $past(level) != '0);

endmodule

bind dsn_tx_client_fifo dsn_tx_client_fifo_cover #(.DEPTH(DEPTH)) u_cover (.*);
