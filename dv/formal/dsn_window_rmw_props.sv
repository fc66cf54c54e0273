// Flip queue of one window macro on a small macro model, with its nothing-lost property.
// Flips are XOR masks, so we keep the XOR of every pushed flip beside the macro. Every flip
// is either applied to the macro exactly once or still held in the intake, the queue, the
// gather register or the access in flight, and once the queue reports its staircase flips
// idle none of the held ones is a staircase flip.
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
    input logic push_sc_i,
    input logic free_i,
    output logic room_o,
    output logic sc_idle_o
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COUNT_W = $clog2(WIDTH) + 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [ROWS-1:0][WIDTH-1:0] image_t;

  // Encodings of the access states, which a hierarchical name cannot reach
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_READ = 2'd1;
  localparam logic [1:0] STATE_HOLD = 2'd2;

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
      .push_sc_i   (push_sc_i),
      .room_o      (room_o),
      .free_i      (free_i),
      .ce_o        (ce),
      .we_o        (we),
      .addr_o      (addr),
      .wdata_o     (wdata),
      .rdata_i     (rdata),
      .ones_o      (ones),
      .zeros_o     (zeros),
      .sc_idle_o   (sc_idle_o),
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

  // RS flips pushed since reset
  logic rs_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
      rs_seen  <= 1'b0;
    end else begin
      expected <= expected_next;
      if (push_i != '0 && !push_sc_i) begin
        rs_seen <= 1'b1;
      end
    end
  end

  // Staircase marks of the gather mask and of the access in flight, kept apart from the queue's
  // own flags. A mask is a staircase one if any flip in it is.
  logic gather_sc_model;
  logic flight_sc_model;
  logic taken_sc;

  always_comb begin
    taken_sc = 1'b0;
    for (int unsigned k = 0; k < POPS; k++) begin
      if (u_rmw.run[k] && u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(k))].sc) begin
        taken_sc = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_sc_model <= 1'b0;
      flight_sc_model <= 1'b0;
    end else begin
      if (u_rmw.run[0]) begin
        gather_sc_model <= (u_rmw.same_row && gather_sc_model) || taken_sc;
      end else if (u_rmw.issue) begin
        gather_sc_model <= 1'b0;
      end
      if (u_rmw.issue) begin
        flight_sc_model <= gather_sc_model;
      end
    end
  end

  // Flips still held by the queue, and whether any of them is a staircase flip. These read
  // the queue's own registers.
  image_t held;
  logic held_sc;
  logic held_rs;
  logic flight_ok;
  logic [PTR_W:0] held_sc_count;

  always_comb begin
    held = '0;
    held_sc = 1'b0;
    held_rs = 1'b0;
    held_sc_count = '0;
    for (int unsigned lane = 0; lane < PUSHES; lane++) begin
      if (u_rmw.stage_valid[lane]) begin
        held[u_rmw.stage_entry[lane].row][u_rmw.stage_entry[lane].bit_index] ^= 1'b1;
        held_sc |= u_rmw.stage_entry[lane].sc;
        held_rs |= !u_rmw.stage_entry[lane].sc;
        held_sc_count += (PTR_W + 1)'(u_rmw.stage_entry[lane].sc);
      end
    end
    for (int unsigned offset = 0; offset < DEPTH; offset++) begin
      if ((PTR_W + 1)'(offset) < u_rmw.filled) begin
        held[u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].row]
            [u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].bit_index] ^= 1'b1;
        held_sc |= u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].sc;
        held_rs |= !u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].sc;
        held_sc_count += (PTR_W + 1)'(u_rmw.queue[PTR_W'(u_rmw.head+PTR_W'(offset))].sc);
      end
    end
    if (u_rmw.gather_valid) begin
      held[u_rmw.gather_row] ^= u_rmw.gather_mask;
      held_sc |= gather_sc_model;
      held_rs |= !gather_sc_model;
    end
    if (2'(u_rmw.state) != STATE_IDLE) begin
      held[u_rmw.flight_row] ^= u_rmw.flight_mask;
      held_sc |= flight_sc_model;
      held_rs |= !flight_sc_model;
    end
    case (2'(u_rmw.state))
      STATE_READ: flight_ok = rdata == macro[u_rmw.flight_row];
      STATE_HOLD: flight_ok = u_rmw.hold == (macro[u_rmw.flight_row] ^ u_rmw.flight_mask);
      STATE_IDLE: flight_ok = 1'b1;
      default: flight_ok = 1'b0;
    endcase
  end

  // Checks
  logic applied_ok;
  logic held_ok;
  logic sc_ok;
  logic port_ok;
  logic count_ok;

  assign applied_ok = !sc_idle_o || rs_seen || macro == expected;
  assign held_ok    = (macro ^ expected) == held;
  assign sc_ok      = !sc_idle_o || !held_sc;
  assign port_ok    = !ce || free_i;
  assign count_ok   = 32'(ones) + 32'(zeros) <= WIDTH;

`ifdef FORMAL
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
      held_p : assert (held_ok);
      sc_held_p : assert (sc_ok);
      port_p : assert (port_ok);
      count_p : assert (count_ok);
    end
  end

  // Invariants that close the induction
  // The intake register holds one flag for all lanes of a cycle
  logic stage_sc_same;

  always_comb begin
    stage_sc_same = 1'b1;
    for (int unsigned lane = 1; lane < PUSHES; lane++) begin
      if (u_rmw.stage_valid[lane] && u_rmw.stage_entry[lane].sc != u_rmw.stage_entry[0].sc) begin
        stage_sc_same = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      flight_p : assert (flight_ok);
      used_p : assert (32'(u_rmw.used) <= DEPTH);
      staged_p :
      assert (32'(u_rmw.used) == 32'(u_rmw.filled) + 32'(u_rmw.stage_count)
            && 32'(u_rmw.stage_count) == $countones(
          u_rmw.stage_valid
      ));
      pointers_p : assert (PTR_W'(u_rmw.tail - u_rmw.head) == PTR_W'(u_rmw.filled));
      sc_count_p : assert (u_rmw.sc_used == held_sc_count);
      stage_sc_p : assert (stage_sc_same);
      rs_seen_p : assert (rs_seen || !held_rs);
      flags_p :
      assert ((!u_rmw.gather_valid || gather_sc_model == u_rmw.gather_sc)
            && (2'(u_rmw.state) == STATE_IDLE || flight_sc_model == u_rmw.flight_sc));
    end
  end
`else
  default clocking @(posedge clk);
  endclocking

  applied_a :
  assert property (disable iff (!rst_n) sc_idle_o && !rs_seen |-> macro == expected);

  held_a :
  assert property (disable iff (!rst_n) (macro ^ expected) == held);

  sc_held_a :
  assert property (disable iff (!rst_n) sc_idle_o |-> !held_sc);

  port_a :
  assert property (disable iff (!rst_n) ce |-> free_i);

  count_a :
  assert property (disable iff (!rst_n) 32'(ones) + 32'(zeros) <= WIDTH);
`endif

endmodule
