// Flip queue of one window macro on a small macro model, with its nothing-lost property.
// Flips are XOR masks, so we keep the XOR of every pushed flip beside the macro: whenever the
// queue reports idle, the macro must hold exactly that. A lost flip leaves a bit unflipped and
// a duplicated one flips it back, so either shows.
module dsn_window_rmw_props #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned PUSHES = 2,
    parameter int unsigned POPS   = 2,
    parameter int unsigned ROWS   = 2,
    parameter int unsigned WIDTH  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [PUSHES-1:0] push_i,
    input logic [PUSHES-1:0][$clog2(ROWS)-1:0] push_row_i,
    input logic [PUSHES-1:0][$clog2(WIDTH)-1:0] push_bit_i,
    input logic free_i,
    output logic room_o,
    output logic idle_o
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COUNT_W = $clog2(WIDTH) + 1;

  typedef logic [ROWS-1:0][WIDTH-1:0] image_t;

  logic               ce;
  logic               we;
  logic [  ROW_W-1:0] addr;
  logic [  WIDTH-1:0] wdata;
  logic [  WIDTH-1:0] rdata;
  logic [COUNT_W-1:0] ones;
  logic [COUNT_W-1:0] zeros;

  dsn_window_rmw #(
      .DEPTH (DEPTH),
      .PUSHES(PUSHES),
      .POPS  (POPS),
      .ROWS  (ROWS),
      .WIDTH (WIDTH)
  ) u_rmw (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (push_i),
      .push_row_i  (push_row_i),
      .push_bit_i  (push_bit_i),
      .room_o      (room_o),
      .free_i      (free_i),
      .ce_o        (ce),
      .we_o        (we),
      .addr_o      (addr),
      .wdata_o     (wdata),
      .rdata_i     (rdata),
      .ones_o      (ones),
      .zeros_o     (zeros),
      .idle_o      (idle_o),
      .access_i    (1'b0),
      .access_row_i('0)
  );

  // Macro model, cleared by the reset so that it starts equal to the expected image. Other
  // users of the macro are not modelled: free_i low only withholds the port.
  image_t macro;
  image_t expected;
  image_t expected_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      macro <= '0;
      rdata <= '0;
    end else if (ce) begin
      if (we) begin
        macro[addr] <= wdata;
      end else begin
        rdata <= macro[addr];
      end
    end
  end

  always_comb begin
    expected_next = expected;
    for (int unsigned lane = 0; lane < PUSHES; lane++) begin
      if (push_i[lane]) begin
        expected_next[push_row_i[lane]][push_bit_i[lane]] ^= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
    end else begin
      expected <= expected_next;
    end
  end

  // Checks
  logic applied_ok;
  logic port_ok;
  logic count_ok;

  assign applied_ok = !idle_o || macro == expected;
  assign port_ok    = !ce || free_i;
  assign count_ok   = 32'(ones) + 32'(zeros) <= WIDTH;

`ifdef FORMAL
  // Invariants that close the induction: the macro differs from the expected image by exactly
  // the flips still queued, gathered or in flight. They read the queue's own registers.
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Encodings of the access states, which a hierarchical name cannot reach
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_READ = 2'd1;
  localparam logic [1:0] STATE_HOLD = 2'd2;

  image_t pending;
  logic   flight_ok;

  always_comb begin
    pending = '0;
    for (int unsigned offset = 0; offset < DEPTH; offset++) begin
      if ((PTR_W + 1)'(offset) < u_rmw.used) begin
        pending[u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].row]
            [u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].bit_index] ^= 1'b1;
      end
    end
    if (u_rmw.gather_valid) begin
      pending[u_rmw.gather_row] ^= u_rmw.gather_mask;
    end
    if (2'(u_rmw.state) != STATE_IDLE) begin
      pending[u_rmw.flight_row] ^= u_rmw.flight_mask;
    end
    case (2'(u_rmw.state))
      STATE_READ: flight_ok = rdata == macro[u_rmw.flight_row];
      STATE_HOLD: flight_ok = u_rmw.hold == (macro[u_rmw.flight_row] ^ u_rmw.flight_mask);
      STATE_IDLE: flight_ok = 1'b1;
      default: flight_ok = 1'b0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      pending_p : assert ((macro ^ expected) == pending);
      flight_p : assert (flight_ok);
      used_p : assert (32'(u_rmw.used) <= DEPTH);
      pointers_p : assert (PTR_W'(u_rmw.tail - u_rmw.head) == PTR_W'(u_rmw.used));
    end
  end

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The window pushes flips only with room for a whole lane set
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (push_i != '0) begin
      assume (room_o);
    end
  end

  always_comb begin
    if (rst_n) begin
      applied_p : assert (applied_ok);
      port_p : assert (port_ok);
      count_p : assert (count_ok);
    end
  end
`else
  default clocking @(posedge clk);
  endclocking

  applied_a :
  assert property (disable iff (!rst_n) idle_o |-> macro == expected);

  port_a :
  assert property (disable iff (!rst_n) ce |-> free_i);

  count_a :
  assert property (disable iff (!rst_n) 32'(ones) + 32'(zeros) <= WIDTH);
`endif

endmodule
