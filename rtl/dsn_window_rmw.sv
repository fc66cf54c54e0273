// Data flips of one window macro. Flips wait in a queue, consecutive flips to one macro row
// are combined into an XOR mask, and each mask is applied by a read and a write in cycles
// where the arrival write and the departure read leave the macro free. One read-modify-write
// is in flight at a time.
module dsn_window_rmw #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned PUSHES = 4,
    parameter int unsigned ROWS   = 256,
    parameter int unsigned WIDTH  = 256
) (
    input  logic                                           clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                           rst_n,
    // verilator lint_on SYNCASYNCNET
    // queue input
    input  logic [          PUSHES-1:0]                    push_i,
    input  logic [          PUSHES-1:0][ $clog2(ROWS)-1:0] push_row_i,
    input  logic [          PUSHES-1:0][$clog2(WIDTH)-1:0] push_bit_i,
    output logic [$clog2(PUSHES+1)-1:0]                    space_o,
    // macro port, used only when free_i
    input  logic                                           free_i,
    output logic                                           ce_o,
    output logic                                           we_o,
    output logic [    $clog2(ROWS)-1:0]                    addr_o,
    output logic [           WIDTH-1:0]                    wdata_o,
    input  logic [           WIDTH-1:0]                    rdata_i,
    // committed flips by old value
    output logic [     $clog2(WIDTH):0]                    ones_o,
    output logic [     $clog2(WIDTH):0]                    zeros_o,
    output logic                                           idle_o,
    // another access to a row of this macro, for the hazard checks
    input  logic                                           access_i,
    input  logic [    $clog2(ROWS)-1:0]                    access_row_i
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BIT_W = $clog2(WIDTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = BIT_W + 1;
  localparam int unsigned LANE_BITS = 8;
  localparam int unsigned LANES = WIDTH / LANE_BITS;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_BITS + 1);
  localparam int unsigned SPACE_W = $clog2(PUSHES + 1);

  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_HOLD
  } rmw_state_e;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [BIT_W-1:0] bit_index;
  } entry_t;

  // Queue
  entry_t             queue        [DEPTH];
  logic   [PTR_W-1:0] head;
  logic   [PTR_W-1:0] tail;
  logic   [  PTR_W:0] used;
  logic               pop;
  entry_t             front;
  logic   [  PTR_W:0] free_entries;
  logic   [  PTR_W:0] pushes;

  assign front = queue[head];
  assign free_entries = (PTR_W + 1)'(DEPTH) - used;
  assign space_o = (free_entries > (PTR_W + 1)'(PUSHES)) ? SPACE_W'(PUSHES) : SPACE_W'(free_entries);
  assign pushes = (PTR_W + 1)'($countones(push_i));

  // Pushes land in lane order behind the tail
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(PUSHES); lane++) begin
      if (push_i[lane]) begin
        queue[tail+PTR_W'($countones(push_i&((PUSHES'(1)<<lane)-1'b1)))] <=
            '{row: push_row_i[lane], bit_index: push_bit_i[lane]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      used <= '0;
    end else begin
      tail <= tail + PTR_W'(pushes);
      if (pop) begin
        head <= head + 1'b1;
      end
      used <= used + pushes - (PTR_W + 1)'(pop);
    end
  end

  // Combining
  logic               gather_valid;
  logic [  ROW_W-1:0] gather_row;
  logic [  WIDTH-1:0] gather_mask;
  logic [COUNT_W-1:0] gather_count;
  logic               queue_ready;
  logic               same_row;
  logic               issue;

  assign queue_ready = used != '0;
  assign same_row = gather_valid && queue_ready && front.row == gather_row;

  // In-flight access
  rmw_state_e               state;
  logic       [  ROW_W-1:0] flight_row;
  logic       [  WIDTH-1:0] flight_mask;
  logic       [COUNT_W-1:0] flight_count;
  logic       [  WIDTH-1:0] hold;
  logic       [  WIDTH-1:0] modified;

  assign issue = state == RMW_IDLE && gather_valid && !same_row && free_i;
  assign pop = queue_ready && (!gather_valid || issue || same_row);
  assign modified = rdata_i ^ flight_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
      gather_row   <= '0;
      gather_count <= '0;
    end else if (pop) begin
      gather_valid <= 1'b1;
      gather_row   <= front.row;
      if (same_row) begin
        gather_count <= gather_mask[front.bit_index] ? gather_count - 1'b1 : gather_count + 1'b1;
      end else begin
        gather_count <= COUNT_W'(1);
      end
    end else if (issue) begin
      gather_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      if (same_row) begin
        gather_mask[front.bit_index] <= !gather_mask[front.bit_index];
      end else begin
        gather_mask <= WIDTH'(1) << front.bit_index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= RMW_IDLE;
      flight_row   <= '0;
      flight_count <= '0;
    end else begin
      case (state)
        RMW_IDLE: begin
          if (issue) begin
            state        <= RMW_READ;
            flight_row   <= gather_row;
            flight_count <= gather_count;
          end
        end
        RMW_READ: begin
          state <= free_i ? RMW_IDLE : RMW_HOLD;
        end
        RMW_HOLD: begin
          if (free_i) begin
            state <= RMW_IDLE;
          end
        end
        default: state <= RMW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      flight_mask <= gather_mask;
    end
    if (state == RMW_READ) begin
      hold <= modified;
    end
  end

  // Macro request
  always_comb begin
    ce_o    = 1'b0;
    we_o    = 1'b0;
    addr_o  = gather_row;
    wdata_o = hold;
    case (state)
      RMW_IDLE: begin
        ce_o = issue;
      end
      RMW_READ: begin
        ce_o    = free_i;
        we_o    = 1'b1;
        addr_o  = flight_row;
        wdata_o = modified;
      end
      RMW_HOLD: begin
        ce_o   = free_i;
        we_o   = 1'b1;
        addr_o = flight_row;
      end
      default: begin
        ce_o = 1'b0;
      end
    endcase
  end

  // Old-value counts, in two steps after the read
  logic [  LANES-1:0][LANE_COUNT_W-1:0] lane_ones;
  logic                                 lanes_valid;
  logic [COUNT_W-1:0]                   lanes_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid <= 1'b0;
      lanes_total <= '0;
      ones_o      <= '0;
      zeros_o     <= '0;
    end else begin
      lanes_valid <= state == RMW_READ;
      lanes_total <= flight_count;
      if (lanes_valid) begin
        ones_o  <= sum_lanes(lane_ones);
        zeros_o <= lanes_total - sum_lanes(lane_ones);
      end else begin
        ones_o  <= '0;
        zeros_o <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ones[lane] <= LANE_COUNT_W'(
          $countones(rdata_i[lane*LANE_BITS+:LANE_BITS] & flight_mask[lane*LANE_BITS+:LANE_BITS]));
    end
  end

  function automatic logic [COUNT_W-1:0] sum_lanes(logic [LANES-1:0][LANE_COUNT_W-1:0] counts);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      total = total + COUNT_W'(counts[lane]);
    end
    return total;
  endfunction

  assign idle_o = !queue_ready && !gather_valid && state == RMW_IDLE;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pushes <= (PTR_W + 1)'(space_o));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> used != '0);

  a_count_matches_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid |-> 32'(gather_count) == $countones(
      gather_mask
  ));

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> state == RMW_IDLE);

  // A word must not be read out or overwritten while flips to it are pending
  logic access_hazard;

  always_comb begin
    access_hazard = 1'b0;
    if (access_i) begin
      if (gather_valid && gather_row == access_row_i) begin
        access_hazard = 1'b1;
      end
      if (state != RMW_IDLE && flight_row == access_row_i) begin
        access_hazard = 1'b1;
      end
      for (int i = 0; i < DEPTH; i++) begin
        if ((PTR_W + 1)'((PTR_W'(i) - head) & PTR_W'(DEPTH - 1)) < used
            && queue[i].row == access_row_i) begin
          access_hazard = 1'b1;
        end
      end
    end
  end

  a_no_flip_after_departure :
  assert property (@(posedge clk) disable iff (!rst_n) !access_hazard);

  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("flip queue depth must be a power of two");
  end
`endif

endmodule
