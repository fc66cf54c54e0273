// Cover points of the deskew unit: lock, each cause of a drop, skew and relock
module dsn_rx_deskew_cover (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 enable_i,
    input logic                 word_valid_o,
    input logic                 force_oof_o,
    input dsn_fec_pkg::deskew_t status_o
);

  localparam logic [dsn_fec_pkg::SKEW_W-1:0] SKEW_LIMIT = dsn_fec_pkg::SKEW_W'(64);

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) enable_i && status_o.locked && !$past(
      status_o.locked
  ));

  // A drop on each cause
  c_lost_lane_oof :
  cover property (@(posedge clk) disable iff (!rst_n) (status_o.lost || status_o.locked) && status_o.lane_oof);

  c_lost_slip :
  cover property (@(posedge clk) disable iff (!rst_n) (status_o.lost || status_o.locked) && status_o.slip);

  c_lost_mfas :
  cover property (@(posedge clk) disable iff (!rst_n) (status_o.lost || status_o.locked) && status_o.mfas_mismatch);

  c_lost_skew :
  cover property (@(posedge clk) disable iff (!rst_n) (status_o.lost || status_o.locked) && status_o.skew_over);

  // Conditions that keep the unit from locking
  c_lane_missing :
  cover property (@(posedge clk) disable iff (!rst_n) enable_i && status_o.lane_missing);

  c_mfas_before_lock :
  cover property (@(posedge clk) disable iff (!rst_n) enable_i && !status_o.locked && status_o.mfas_mismatch);

  c_skew_over_before_lock :
  cover property (@(posedge clk) disable iff (!rst_n) enable_i && !status_o.locked && status_o.skew_over);

  // Locked at exactly the skew limit
  c_skew_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) status_o.locked && status_o.skew == SKEW_LIMIT);

  c_force_oof :
  cover property (@(posedge clk) disable iff (!rst_n) force_oof_o);

  // Locked again after a drop
  logic lost_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_seen <= 1'b0;
    else if (status_o.lost) lost_seen <= 1'b1;
  end

  c_relock :
  cover property (@(posedge clk) disable iff (!rst_n) lost_seen && word_valid_o);

  c_lane_lof :
  cover property (@(posedge clk) disable iff (!rst_n) enable_i && status_o.locked && $past(
      |status_o.lane_lof
  ) && ~|status_o.lane_lof);

endmodule

bind dsn_rx_deskew dsn_rx_deskew_cover u_cover (.*);
