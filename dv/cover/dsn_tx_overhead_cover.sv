// Cover points of the transmit mode shadows: where in the multiframe the mode register
// changes, and the announce and apply steps that follow
module dsn_tx_overhead_cover (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input dsn_fec_pkg::fec_mode_e                                  mode_i,
    input logic                   [dsn_fec_pkg::FRAME_INDEX_W-1:0] mfas,
    input logic                                                    take_i,
    input logic                                                    mf_start,
    input logic                                                    first,
    input dsn_fec_pkg::fec_mode_e                                  announced,
    input dsn_fec_pkg::fec_mode_e                                  announced_now,
    input dsn_fec_pkg::fec_mode_e                                  applied,
    input dsn_fec_pkg::fec_mode_e                                  applied_now
);

  localparam int unsigned LAST_MFAS = dsn_fec_pkg::MF_FRAMES - 1;

  dsn_fec_pkg::fec_mode_e mode_past;
  logic                   mode_written;

  always_ff @(posedge clk) begin
    mode_past <= mode_i;
  end

  assign mode_written = mode_i != mode_past;

  c_mode_switch_first_frame :
  cover property (@(posedge clk) disable iff (!rst_n) mode_written && mfas == '0);

  c_mode_switch_middle :
  cover property (@(posedge clk) disable iff (!rst_n) mode_written && mfas != '0 && 32'(mfas) != LAST_MFAS);

  c_mode_switch_last_frame :
  cover property (@(posedge clk) disable iff (!rst_n) mode_written && 32'(mfas) == LAST_MFAS);

  c_mode_announced :
  cover property (@(posedge clk) disable iff (!rst_n) take_i && mf_start && !first && announced_now != announced);

  c_mode_applied :
  cover property (@(posedge clk) disable iff (!rst_n) take_i && mf_start && !first && applied_now != applied);

endmodule

bind dsn_tx_overhead dsn_tx_overhead_cover u_cover (.*);
