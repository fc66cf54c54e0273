// Clock gate model for the proofs, read in place of the RTL wrapper. The proofs step every
// flop on each cycle, so the gated clock is the plain clock here, and each wrapper asserts
// that the flops behind a gate change only in cycles whose enable opens it. Together the two
// give the same behaviour as the latch-based gate.
module dsn_clock_gate (
    input  logic clk,
    // verilator lint_off UNUSEDSIGNAL
    input  logic enable_i,
    input  logic test_en_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic gclk
);

  assign gclk = clk;

endmodule
