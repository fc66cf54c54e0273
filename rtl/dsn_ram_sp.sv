// Single-port RAM wrapper. Reads have one cycle of latency, and rdata_o is undefined in
// the cycle after a write (the macro models drive X there, the array forms hold).
module dsn_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_SHORT_DEPTH = 64;
  localparam int unsigned MACRO_WIDE = 256;
  localparam int unsigned MACRO_NARROW = 32;

  // 256-deep memories are tiled across macros side by side
  if (DEPTH == MACRO_DEPTH && WIDTH % MACRO_WIDE == 0) begin : g_macro_wide
    for (genvar tile = 0; tile < WIDTH / MACRO_WIDE; tile++) begin : g_tile
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[tile*MACRO_WIDE+:MACRO_WIDE]),
          .rd_out (rdata_o[tile*MACRO_WIDE+:MACRO_WIDE])
      );
    end
  end else if (DEPTH == MACRO_DEPTH && WIDTH % MACRO_NARROW == 0) begin : g_macro_narrow
    for (genvar tile = 0; tile < WIDTH / MACRO_NARROW; tile++) begin : g_tile
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[tile*MACRO_NARROW+:MACRO_NARROW]),
          .rd_out (rdata_o[tile*MACRO_NARROW+:MACRO_NARROW])
      );
    end
  end else if (DEPTH == MACRO_SHORT_DEPTH && WIDTH % MACRO_WIDE == 0) begin : g_macro_short
    for (genvar tile = 0; tile < WIDTH / MACRO_WIDE; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[tile*MACRO_WIDE+:MACRO_WIDE]),
          .rd_out (rdata_o[tile*MACRO_WIDE+:MACRO_WIDE])
      );
    end
  end else begin : g_array
    // Arrays up to 4,096 bits are meant to map to flops, larger odd sizes are
    // left to synthesis as a plain array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("RAM needs at least two words");
  end

  a_addr_known :
  assert property (@(posedge clk) ce_i |-> !$isunknown({we_i, addr_i}));

  a_addr_range :
  assert property (@(posedge clk) ce_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule
