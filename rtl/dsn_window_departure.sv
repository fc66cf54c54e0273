// Departure timing of the window. One bit per cycle records whether a word arrived, in a
// 256 x 32 RAM used as an 8,192-cycle delay line, and due_o rises LEAD cycles before the
// departure of a word that arrived L cycles earlier. The RAM is written once and read once
// every 32 cycles, at different phases, so its single port never conflicts.
module dsn_window_departure
  import dsn_fec_pkg::*;
#(
    parameter int unsigned LEAD = 2,
    // Narrower time for the formal proofs only
    parameter int unsigned TIME_W = LATENCY_W,
    parameter int unsigned MIN_LATENCY = LATENCY_MIN,
    parameter int unsigned DEFAULT_LATENCY = LATENCY_DEFAULT
) (
    input  logic              clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [TIME_W-1:0] latency_i,
    input  logic              arrival_i,
    output logic [TIME_W-1:0] now_o,
    output logic [TIME_W-1:0] lookup_o,
    output logic              due_o
);

  localparam int unsigned SLICE_BITS = 32;
  localparam int unsigned PHASE_W = $clog2(SLICE_BITS);
  localparam int unsigned SLICES = (1 << TIME_W) / SLICE_BITS;
  localparam int unsigned SLICE_W = $clog2(SLICES);
  localparam logic [PHASE_W-1:0] READ_PHASE = PHASE_W'(8);

  logic [    TIME_W-1:0] now;
  logic [    TIME_W-1:0] lookup;
  logic [SLICE_BITS-1:0] arrivals;
  logic [SLICE_BITS-1:0] current_row;
  logic [SLICE_BITS-1:0] next_row;
  logic                  started;
  logic                  read_pending;

  logic                  write_now;
  logic                  read_now;
  logic [   SLICE_W-1:0] ram_addr;
  logic [SLICE_BITS-1:0] ram_rdata;

  // Registered, so the departure decision starts from a flop
  localparam logic [TIME_W-1:0] LOOKUP_RESET = TIME_W'(LEAD) - TIME_W'(DEFAULT_LATENCY);

  // The write owns phase 0, so a read that falls on it slips one cycle
  assign write_now = now[PHASE_W-1:0] == '0;
  assign read_now = (lookup[PHASE_W-1:0] == READ_PHASE && !write_now)
      || (lookup[PHASE_W-1:0] == READ_PHASE + 1'b1 && now[PHASE_W-1:0] == PHASE_W'(1));
  assign ram_addr = write_now ? now[TIME_W-1:PHASE_W] - 1'b1 : lookup[TIME_W-1:PHASE_W] + 1'b1;

  dsn_ram_sp #(
      .DEPTH(SLICES),
      .WIDTH(SLICE_BITS)
  ) u_line (
      .clk(clk),
      .ce_i(write_now || read_now),
      .we_i(write_now),
      .addr_i(ram_addr),
      .wdata_i(arrivals),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now          <= '0;
      lookup       <= LOOKUP_RESET;
      arrivals     <= '0;
      current_row  <= '0;
      next_row     <= '0;
      started      <= 1'b0;
      read_pending <= 1'b0;
    end else begin
      now                        <= now + 1'b1;
      lookup                     <= now + TIME_W'(LEAD + 1) - latency_i;
      arrivals[now[PHASE_W-1:0]] <= arrival_i;
      read_pending               <= read_now;
      if (read_pending) begin
        next_row <= ram_rdata;
      end
      if (lookup[PHASE_W-1:0] == '1) begin
        current_row <= next_row;
      end
      // Set in the cycle before lookup reaches zero, so that the word of the first cycle after
      // reset, which falls due when lookup is zero, is not masked
      if (lookup == '1) begin
        started <= 1'b1;
      end
    end
  end

  assign due_o    = started && current_row[lookup[PHASE_W-1:0]];
  assign now_o    = now;
  assign lookup_o = lookup;

`ifndef SYNTHESIS
  a_lookup_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> lookup == now + TIME_W'(LEAD) - latency_i);

  a_latency_steady :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> $stable(latency_i));

  a_latency_range :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> 32'(latency_i) >= MIN_LATENCY);

  a_no_port_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_now && read_now));

  a_row_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) lookup[PHASE_W-1:0] == '1 |-> !read_pending);
`endif

endmodule
