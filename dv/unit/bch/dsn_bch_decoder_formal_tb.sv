// Component decoder in its t = 2 form for the unit testbench
module dsn_bch_decoder_formal_tb (
    input  logic                   clk,
    input  logic                   rst_n,
    input  dsn_fec_pkg::bch_req_t  req_i,
    output dsn_fec_pkg::bch_resp_t resp_o
);

  dsn_bch_decoder #(
      .CFG(dsn_fec_pkg::DSN_CFG_FORMAL)
  ) u_decoder (
      .clk   (clk),
      .rst_n (rst_n),
      .req_i (req_i),
      .resp_o(resp_o)
  );

endmodule
