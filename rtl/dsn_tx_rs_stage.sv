// RS encoder stage of the transmit chain
//
// The RS encoder sees every frame word but its parity is used only for frames
// whose applied mode is RS. The word fields ride alongside the encoder in a
// delay line of the encoder's latency, so staircase words pass unchanged.
module dsn_tx_rs_stage
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type tx_word_t = dsn_fec_pkg::tx_word_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  tx_word_t in_i,
    output tx_word_t out_o
);

  localparam int unsigned RS_ENC_LATENCY = 4;

  logic                    rs_valid;
  logic [      WORD_W-1:0] rs_data;
  logic [WORD_INDEX_W-1:0] rs_word_index;

  dsn_rs_encoder #(
      .CFG(CFG)
  ) u_rs_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(in_i.valid),
      .in_data_i(in_i.data),
      .in_word_index_i(in_i.word_index),
      .out_valid_o(rs_valid),
      .out_data_o(rs_data),
      .out_word_index_o(rs_word_index)
  );

  // Word fields alongside the encoder
  logic     [RS_ENC_LATENCY-1:0] delay_valid;
  tx_word_t [RS_ENC_LATENCY-1:0] delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[RS_ENC_LATENCY-2:0], in_i.valid};
    end
  end

  always_ff @(posedge clk) begin
    delay <= {delay[RS_ENC_LATENCY-2:0], in_i};
  end

  // Mode select
  always_comb begin
    out_o       = delay[RS_ENC_LATENCY-1];
    out_o.valid = delay_valid[RS_ENC_LATENCY-1];
    if (delay[RS_ENC_LATENCY-1].mode == MODE_RS) begin
      out_o.data = rs_data;
    end
  end

`ifndef SYNTHESIS
  // The delay line must match the encoder
  a_latency_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid == delay_valid[RS_ENC_LATENCY-1]);
  a_latency_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_valid |-> rs_word_index == delay[RS_ENC_LATENCY-1].word_index);
`endif

endmodule
