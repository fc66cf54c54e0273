// Reset synchronizer with its assertion and release properties
module dsn_reset_sync_props #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned COUNT_W = $clog2(STAGES + 1);

  logic rst_sync_n;

  dsn_reset_sync #(
      .STAGES(STAGES)
  ) u_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Rising edges seen with the input reset released, saturating
  logic [COUNT_W-1:0] released_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_edges <= '0;
    end else if (released_edges < COUNT_W'(STAGES)) begin
      released_edges <= released_edges + 1'b1;
    end
  end

  logic release_due;

  assign release_due = released_edges >= COUNT_W'(STAGES);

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
    if (!rst_n) begin
      assert_with_input_p : assert (!rst_sync_n);
    end else begin
      release_after_stages_p : assert (rst_sync_n == release_due);
    end
  end
`else
  // Concurrent forms for simulation
  default clocking @(posedge clk);
  endclocking

  assert_with_input_a :
  assert property (!rst_n |-> !rst_sync_n);

  release_after_stages_a :
  assert property (rst_n |-> rst_sync_n == release_due);

  release_exact_a :
  assert property ($rose(rst_n) ##0 rst_n [* STAGES + 1] |-> rst_sync_n);

  hold_until_stages_a :
  assert property ($rose(rst_n) |-> !rst_sync_n [* STAGES]);
`endif

endmodule
