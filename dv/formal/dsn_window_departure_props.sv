// Departure timing of the window with a short delay line, checked against a plain shift
// register of arrivals. The word that arrived in cycle t must be due in exactly cycle
// t + L - LEAD, for every arrival pattern, so departures keep the arrival order and the
// latency never varies.
module dsn_window_departure_props #(
    parameter int unsigned LEAD = 2,
    parameter int unsigned LATENCY_W = 7,
    parameter int unsigned LATENCY_MIN = 64,
    parameter int unsigned LATENCY_MAX = (1 << LATENCY_W) - 1,
    // Arrivals only in the first cycle after reset
    parameter bit FIRST_ONLY = 1'b0,
    // Delay line invariants for an induction
    parameter bit INVARIANTS = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [LATENCY_W-1:0] latency_i,
    input logic                 arrival_i
);

  localparam int unsigned SPAN = 1 << LATENCY_W;
  // The shift register reaches back over the whole delay line and one more slice
  localparam int unsigned HISTORY = SPAN + 64;
  localparam int unsigned AGE_W = $clog2(HISTORY + 1);

  logic [LATENCY_W-1:0] now;
  logic [LATENCY_W-1:0] lookup;
  logic                 due;

  dsn_window_departure #(
      .LEAD       (LEAD),
      .TIME_W     (LATENCY_W),
      .MIN_LATENCY(LATENCY_MIN)
  ) u_departure (
      .clk      (clk),
      .rst_n    (rst_n),
      .latency_i(latency_i),
      .arrival_i(arrival_i),
      .now_o    (now),
      .lookup_o (lookup),
      .due_o    (due)
  );

  // Arrivals of the last cycles, newest in bit 0, and the cycles since reset
  logic [HISTORY-1:0] history;
  logic [  AGE_W-1:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
      age     <= '0;
    end else begin
      history <= {history[HISTORY-2:0], arrival_i};
      if (age < AGE_W'(HISTORY)) begin
        age <= age + 1'b1;
      end
    end
  end

  logic [LATENCY_W-1:0] delay;
  logic                 expected;
  logic                 due_ok;

  assign delay    = latency_i - LATENCY_W'(LEAD);
  assign expected = AGE_W'(delay) <= age && history[delay-1'b1];
  assign due_ok   = due == expected;

`ifdef FORMAL
  logic first_cycle = 1'b1;
  logic [LATENCY_W-1:0] first_latency;

  always_ff @(posedge clk) begin
    first_cycle   <= 1'b0;
    first_latency <= latency_i;
  end

  // L is held for the whole run and lies in the range that the window is built for
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (latency_i == first_latency);
    end
    assume (32'(latency_i) >= LATENCY_MIN && 32'(latency_i) <= LATENCY_MAX);
    if (FIRST_ONLY && age != '0) begin
      assume (!arrival_i);
    end
  end

  always_comb begin
    if (rst_n) begin
      due_p : assert (due_ok);
    end
  end

  // Every register of the delay line against the shift register. They read the module's own
  // registers and its RAM, so they belong to the proof only.
  if (INVARIANTS) begin : g_invariants
    localparam int unsigned SLICE = 32;
    localparam int unsigned SLICES = SPAN / SLICE;
    localparam int unsigned INDEX_W = $clog2(HISTORY);

    logic [LATENCY_W-1:0] now_q;
    logic [LATENCY_W-1:0] lookup_q;
    logic [    SLICE-1:0] arrivals_q;
    logic [    SLICE-1:0] current_q;
    logic [    SLICE-1:0] next_q;
    logic [    SLICE-1:0] rdata_q;
    logic [    SLICE-1:0] mem_q      [SLICES];
    logic                 started_q;
    logic                 pending_q;

    assign now_q      = u_departure.now;
    assign lookup_q   = u_departure.lookup;
    assign arrivals_q = u_departure.arrivals;
    assign current_q  = u_departure.current_row;
    assign next_q     = u_departure.next_row;
    assign rdata_q    = u_departure.ram_rdata;
    assign started_q  = u_departure.started;
    assign pending_q  = u_departure.read_pending;

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      assign mem_q[slice] = u_departure.u_line.g_array.mem[slice];
    end

    logic                 time_ok;
    logic                 arrivals_ok;
    logic                 slices_ok;
    logic                 rows_ok;
    logic                 pending_ok;
    logic [          4:0] phase;
    logic [          4:0] last_phase;
    logic [LATENCY_W-1:0] last_lookup;
    logic [LATENCY_W-1:0] last_now;

    always_comb begin
      phase = lookup_q[4:0];
      last_lookup = lookup_q - 1'b1;
      last_now = now_q - 1'b1;
      last_phase = last_lookup[4:0];

      time_ok = (age >= AGE_W'(HISTORY) || now_q == LATENCY_W'(age))
          && (age == '0 || lookup_q == now_q - delay)
          && started_q == (age >= AGE_W'(delay))
          && (age >= AGE_W'(HISTORY) || (history >> age) == '0);

      arrivals_ok = 1'b1;
      for (int unsigned i = 0; i < SLICE; i++) begin
        if (arrivals_q[i] != history[INDEX_W'(5'(now_q-1'b1-LATENCY_W'(i)))]) begin
          arrivals_ok = 1'b0;
        end
      end

      // A slice is written at the start of the next one, so the latest write of slice s was
      // D cycles ago, and its bit i arrived D + 32 - i cycles ago
      slices_ok = 1'b1;
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        logic [LATENCY_W-1:0] since;
        int unsigned distance;
        since = now_q - LATENCY_W'(SLICE * (slice + 1));
        distance = (since == '0) ? SPAN : 32'(since);
        if (32'(age) >= distance) begin
          for (int unsigned i = 0; i < SLICE; i++) begin
            if (mem_q[slice][i] != history[INDEX_W'(distance+SLICE-i-1)]) begin
              slices_ok = 1'b0;
            end
          end
        end
      end

      // The current row holds the slice of lookup, the next row the slice after it once read
      rows_ok = 1'b1;
      for (int unsigned i = 0; i < SLICE; i++) begin
        if (age >= AGE_W'(delay)
            && current_q[i] != history[INDEX_W'(32'(delay)+32'(phase)-i-1)]) begin
          rows_ok = 1'b0;
        end
        if (phase >= 5'd11 && 32'(age) + SLICE >= 32'(delay) + 32'(phase)
            && next_q[i] != history[INDEX_W'(32'(delay)+32'(phase)-SLICE-i-1)]) begin
          rows_ok = 1'b0;
        end
      end

      pending_ok = age < AGE_W'(2)
          || (pending_q == ((last_phase == 5'd8 && last_now[4:0] != '0)
          || (last_phase == 5'd9 && last_now[4:0] == 5'd1))
          && (!pending_q || rdata_q == mem_q[last_lookup[LATENCY_W-1:5]+1'b1]));
    end

    always_comb begin
      if (rst_n) begin
        time_p : assert (time_ok);
        arrivals_p : assert (arrivals_ok);
        slices_p : assert (slices_ok);
        rows_p : assert (rows_ok);
        pending_p : assert (pending_ok);
      end
    end
  end
`else
  default clocking @(posedge clk);
  endclocking

  due_a :
  assert property (disable iff (!rst_n) due == expected);
`endif

endmodule
