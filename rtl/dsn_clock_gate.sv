// Clock gate wrapper
module dsn_clock_gate (
    input  logic clk,
    input  logic enable_i,
    input  logic test_en_i,
    output logic gclk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable_i),
      .SE  (test_en_i),
      .GCLK(gclk)
  );
`else
  logic enable_latched;

  // Transparent while the clock is low, so the enable cannot glitch the gated clock
  always_latch begin
    if (!clk) begin
      enable_latched = enable_i | test_en_i;
    end
  end

  assign gclk = clk & enable_latched;
`endif

endmodule
