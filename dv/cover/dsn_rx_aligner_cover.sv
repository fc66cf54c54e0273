// Cover points of the aligner: frame and multiframe loss and recovery
module dsn_rx_aligner_cover (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  oof_event_o,
    input logic                                  lof_event_o,
    input logic                                  confirm,
    input logic                                  have_position,
    input logic                                  same_position,
    input logic                                  in_frame,
    input logic                                  lof,
    input logic                                  frame_start,
    input logic                                  base_locked,
    input logic [dsn_fec_pkg::FRAME_INDEX_W-1:0] mfas,
    input logic [dsn_fec_pkg::FRAME_INDEX_W-1:0] index_next,
    input logic                                  lost,
    input logic                                  mode_event_o
);

  c_oof :
  cover property (@(posedge clk) disable iff (!rst_n) oof_event_o);

  c_lof :
  cover property (@(posedge clk) disable iff (!rst_n) lof_event_o);

  c_lof_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame && $past(lof) && !lof);

  // In frame again after losing it, at the old position or a new one
  c_relock_same :
  cover property (@(posedge clk) disable iff (!rst_n) confirm && have_position && same_position);

  c_relock_new :
  cover property (@(posedge clk) disable iff (!rst_n) confirm && have_position && !same_position);

  c_mf_jump :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && base_locked && mfas != index_next);

  c_mf_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost);

  c_rx_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n) mode_event_o);

endmodule

bind dsn_rx_aligner dsn_rx_aligner_cover u_cover (.*);
