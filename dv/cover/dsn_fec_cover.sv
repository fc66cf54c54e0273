// Cover points of the top level: resets under traffic, APB errors and the datapath events
module dsn_fec_cover (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sys_rst_n,
    input logic                    tx_rst_n,
    input logic                    rx_rst_n,
    input logic                    tx_client_tvalid_i,
    input logic                    tx_client_tready_o,
    input logic                    tx_line_valid_o,
    input logic                    rx_client_tvalid_o,
    input logic                    rx_in_valid,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic                    pslverr_o,
    input dsn_fec_pkg::dsn_event_t events
);

  // Traffic in the cycle before, sampled without reset so that it survives into rst_n low
  logic tx_traffic_q;
  logic rx_traffic_q;

  always_ff @(posedge clk) begin
    tx_traffic_q <= tx_line_valid_o && tx_client_tvalid_i;
    rx_traffic_q <= rx_in_valid && rx_client_tvalid_o;
  end

  // Resets in mid-traffic
  c_rst_n_traffic :
  cover property (@(posedge clk) !rst_n && tx_traffic_q && rx_traffic_q);

  c_tx_reset_traffic :
  cover property (@(posedge clk) disable iff (!sys_rst_n) !tx_rst_n && tx_traffic_q);

  c_rx_reset_traffic :
  cover property (@(posedge clk) disable iff (!sys_rst_n) !rx_rst_n && rx_traffic_q);

  // APB error responses
  c_apb_read_error :
  cover property (@(posedge clk) disable iff (!sys_rst_n) psel_i && penable_i && !pwrite_i && pslverr_o);

  c_apb_write_error :
  cover property (@(posedge clk) disable iff (!sys_rst_n) psel_i && penable_i && pwrite_i && pslverr_o);

  // Receive events
  c_early_departure :
  cover property (@(posedge clk) disable iff (!rx_rst_n) events.early_event);

  c_overrun :
  cover property (@(posedge clk) disable iff (!rx_rst_n) events.overrun_event);

  // Fill after the client has sent data, so an underrun of the client FIFO
  logic client_seen_q;

  always_ff @(posedge clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      client_seen_q <= 1'b0;
    end else if (tx_client_tvalid_i && tx_client_tready_o) begin
      client_seen_q <= 1'b1;
    end
  end

  c_underrun_fill :
  cover property (@(posedge clk) disable iff (!tx_rst_n) client_seen_q && events.fill_event);

endmodule

bind dsn_fec dsn_fec_cover u_cover (.*);
