// Data flips of one window macro. Flips wait in a queue, consecutive flips to one macro row
// are combined into an XOR mask (up to four taken from the queue a cycle), and each mask is
// applied by a read and a write in cycles where the arrival write and the departure read
// leave the macro free. One read-modify-write is in flight at a time. Staircase flips are
// tagged and counted apart from RS flips, so that the scheduler can check their landing.
module dsn_window_rmw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned PUSHES = 16,
    parameter int unsigned POPS   = 4,
    parameter int unsigned ROWS   = 256,
    parameter int unsigned WIDTH  = 256
) (
    input  logic                                       clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_n,
    // verilator lint_on SYNCASYNCNET
    // queue input
    input  logic [      PUSHES-1:0]                    push_i,
    input  logic [      PUSHES-1:0][ $clog2(ROWS)-1:0] push_row_i,
    input  logic [      PUSHES-1:0][$clog2(WIDTH)-1:0] push_bit_i,
    input  logic                                       push_sc_i,
    output logic                                       room_o,
    // macro port, used only when free_i
    input  logic                                       free_i,
    output logic                                       ce_o,
    output logic                                       we_o,
    output logic [$clog2(ROWS)-1:0]                    addr_o,
    output logic [       WIDTH-1:0]                    wdata_o,
    input  logic [       WIDTH-1:0]                    rdata_i,
    // committed flips by old value
    output logic [ $clog2(WIDTH):0]                    ones_o,
    output logic [ $clog2(WIDTH):0]                    zeros_o,
    output logic                                       sc_idle_o,
    // another access to a row of this macro, for the hazard checks
    input  logic                                       access_i,
    input  logic [$clog2(ROWS)-1:0]                    access_row_i
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BIT_W = $clog2(WIDTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = BIT_W + 1;
  localparam int unsigned LANE_BITS = 8;
  localparam int unsigned LANES = WIDTH / LANE_BITS;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_BITS + 1);

  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_HOLD
  } rmw_state_e;

  typedef struct packed {
    logic             sc;
    logic [ROW_W-1:0] row;
    logic [BIT_W-1:0] bit_index;
  } entry_t;

  // Queue
  entry_t             queue       [DEPTH];
  logic   [PTR_W-1:0] head;
  logic   [PTR_W-1:0] tail;
  logic   [  PTR_W:0] used;
  logic   [  PTR_W:0] sc_used;
  logic   [  PTR_W:0] pops;
  logic   [  PTR_W:0] sc_pops;
  entry_t [ POPS-1:0] front;
  logic   [ POPS-1:0] front_valid;
  logic   [  PTR_W:0] pushes;

  always_comb begin
    for (int k = 0; k < int'(POPS); k++) begin
      front[k]       = queue[head+PTR_W'(k)];
      front_valid[k] = used > (PTR_W + 1)'(k);
    end
  end

  // A macro takes pushes only with room for a whole lane set, so the split needs no count
  assign room_o = used <= (PTR_W + 1)'(DEPTH - PUSHES);
  assign pushes = (PTR_W + 1)'($countones(push_i));

  // Pushes land in lane order behind the tail
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(PUSHES); lane++) begin
      if (push_i[lane]) begin
        queue[tail+PTR_W'($countones(push_i&((PUSHES'(1)<<lane)-1'b1)))] <=
            '{sc: push_sc_i, row: push_row_i[lane], bit_index: push_bit_i[lane]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head    <= '0;
      tail    <= '0;
      used    <= '0;
      sc_used <= '0;
    end else begin
      tail    <= tail + PTR_W'(pushes);
      head    <= head + PTR_W'(pops);
      used    <= used + pushes - pops;
      sc_used <= sc_used + (push_sc_i ? pushes : '0) - sc_pops;
    end
  end

  // Combining
  logic             gather_valid;
  logic             gather_sc;
  logic [ROW_W-1:0] gather_row;
  logic [WIDTH-1:0] gather_mask;
  logic             queue_ready;
  logic             same_row;
  logic             issue;
  logic             keep;
  logic [ROW_W-1:0] base_row;
  logic [ POPS-1:0] run;
  logic [WIDTH-1:0] run_mask;

  assign queue_ready = used != '0;
  assign same_row = gather_valid && queue_ready && front[0].row == gather_row;

  // In-flight access
  rmw_state_e             state;
  logic                   flight_sc;
  logic       [ROW_W-1:0] flight_row;
  logic       [WIDTH-1:0] flight_mask;
  logic       [WIDTH-1:0] hold;
  logic       [WIDTH-1:0] modified;

  assign issue = state == RMW_IDLE && gather_valid && !same_row && free_i;
  assign keep = gather_valid && !issue;
  assign base_row = keep ? gather_row : front[0].row;
  assign modified = rdata_i ^ flight_mask;

  // Take the run of queue entries at the head that hit the gathered row. Both row compares
  // are made ahead of the issue decision, which then only selects between them.
  always_comb begin
    logic open;
    logic hit;
    open     = 1'b1;
    pops     = '0;
    sc_pops  = '0;
    run_mask = '0;
    for (int k = 0; k < int'(POPS); k++) begin
      hit    = keep ? front[k].row == gather_row : front[k].row == front[0].row;
      open   = open && front_valid[k] && hit;
      run[k] = open;
      pops   = pops + (PTR_W + 1)'(open);
      sc_pops = sc_pops + (PTR_W + 1)'(open && front[k].sc);
      if (open) begin
        run_mask = run_mask ^ (WIDTH'(1) << front[k].bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
      gather_row   <= '0;
      gather_sc    <= 1'b0;
    end else if (run[0]) begin
      gather_valid <= 1'b1;
      gather_row   <= base_row;
      gather_sc    <= (keep && gather_sc) || sc_pops != '0;
    end else if (issue) begin
      gather_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (run[0]) begin
      gather_mask <= (keep ? gather_mask : '0) ^ run_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= RMW_IDLE;
      flight_row <= '0;
      flight_sc  <= 1'b0;
    end else begin
      case (state)
        RMW_IDLE: begin
          if (issue) begin
            state      <= RMW_READ;
            flight_row <= gather_row;
            flight_sc  <= gather_sc;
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
  logic [LANES-1:0][LANE_COUNT_W-1:0] lane_ones;
  logic [LANES-1:0][LANE_COUNT_W-1:0] lane_zeros;
  logic                               lanes_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid <= 1'b0;
      ones_o      <= '0;
      zeros_o     <= '0;
    end else begin
      lanes_valid <= state == RMW_READ;
      if (lanes_valid) begin
        ones_o  <= sum_lanes(lane_ones);
        zeros_o <= sum_lanes(lane_zeros);
      end else begin
        ones_o  <= '0;
        zeros_o <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ones[lane] <= LANE_COUNT_W'($countones(
          rdata_i[lane*LANE_BITS+:LANE_BITS] & flight_mask[lane*LANE_BITS+:LANE_BITS]
      ));
      lane_zeros[lane] <= LANE_COUNT_W'($countones(
          ~rdata_i[lane*LANE_BITS+:LANE_BITS] & flight_mask[lane*LANE_BITS+:LANE_BITS]
      ));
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

  assign sc_idle_o = sc_used == '0 && !(gather_valid && gather_sc)
      && !(state != RMW_IDLE && flight_sc);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pushes != '0 |-> room_o);

  a_sc_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sc_used <= used);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pops <= used);

  a_run_is_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (run & (run + 1'b1)) == '0);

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
    assert (DEPTH >= PUSHES && POPS <= DEPTH)
    else $error("flip queue too shallow for its ports");
  end
`endif

endmodule
