// Window memory at the formal size, with its departure timing cut. The proof drives the due
// pulse from its own arrivals DELAY cycles late, as the departure unit does L - 2 cycles late,
// and checks that every word leaves two cycles after its due pulse, in arrival order and as
// it came, whatever the bank of the arrival and of the departure.
module dsn_window_memory_props #(
    localparam dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG_FORMAL,
    localparam int unsigned TIME_W = dsn_fec_pkg::latency_width(CFG),
    localparam int unsigned WORDS = dsn_fec_pkg::win_words(CFG),
    localparam int unsigned ADDR_W = $clog2(WORDS),
    // Longest delay from an arrival to its due pulse that the proof takes
    localparam int unsigned MAX_DELAY = 12
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ahead_i,
    input dsn_formal_pkg::rx_word_t              word_i,
    input logic                     [       3:0] delay_i,
    input logic                     [TIME_W-1:0] latency_i
);

  import dsn_fec_pkg::*;

  typedef dsn_formal_pkg::rx_word_t word_t;
  typedef dsn_formal_pkg::dep_word_t dep_t;
  typedef dsn_formal_pkg::flip_t flip_t;

  localparam int unsigned GROUP_FLIPS = CFG.lanes * CFG.t;
  localparam int unsigned HISTORY = MAX_DELAY + 3;

  // Arrivals two cycles after their announcement, at the next window address
  logic [1:0] ahead_q;
  logic [ADDR_W-1:0] addr_q;
  word_t word;
  dep_t dep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      addr_q  <= '0;
    end else begin
      ahead_q <= {ahead_q[0], ahead_i};
      if (word.valid) begin
        addr_q <= (32'(addr_q) == WORDS - 1) ? '0 : addr_q + 1'b1;
      end
    end
  end

  always_comb begin
    word       = word_i;
    word.valid = ahead_q[1];
    word.addr  = addr_q;
    word.flush = 1'b0;
  end

  dsn_window_memory #(
      .CFG       (CFG),
      .rx_word_t (word_t),
      .dep_word_t(dep_t),
      .flip_t    (flip_t)
  ) u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .latency_i      (latency_i),
      .word_i         (word),
      .arrival_ahead_i(ahead_i),
      .dep_o          (dep),
      .sc_flip_i      ('0),
      .sc_flip_valid_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      .sc_flip_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .rs_flip_i      ('0),
      .rs_flip_valid_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      .rs_flip_ready_o(),
      .sc_flips_idle_o(),
      .flip_count_o   (),
      .early_o        ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Arrivals of the last cycles, newest first
  logic  [HISTORY-1:0] past_valid;
  word_t               past_word  [HISTORY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[HISTORY-2:0], word.valid};
    end
  end

  always_ff @(posedge clk) begin
    past_word[0] <= word;
    for (int unsigned age = 1; age < HISTORY; age++) begin
      past_word[age] <= past_word[age-1];
    end
  end

  // The word due now arrived delay_i cycles ago and leaves two cycles later
  logic  due_expected;
  logic  leave_expected;
  word_t leaving;
  logic  order_ok;

  assign due_expected = past_valid[delay_i-1];
  assign leave_expected = past_valid[delay_i+1];
  assign leaving = past_word[delay_i+1];
  assign order_ok = dep.valid == leave_expected && (!dep.valid || (!dep.early
      && dep.data == leaving.data && dep.word_index == leaving.word_index
      && dep.frame_index == leaving.frame_index && dep.mf_locked == leaving.mf_locked
      && dep.mode == leaving.mode && dep.mode_unknown == leaving.mode_unknown));

`ifdef FORMAL
  logic first_cycle = 1'b1;
  logic [3:0] held_delay;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    held_delay  <= delay_i;
  end

  // The departure timing is cut in the script, so its due pulse is free here
  always_comb begin
    assume (rst_n == !first_cycle);
    assume (delay_i >= 3 && 32'(delay_i) <= MAX_DELAY);
    if (!first_cycle) begin
      assume (delay_i == held_delay);
    end
    assume (u_mem.due == due_expected);
  end

  always_comb begin
    if (rst_n) begin
      order_p : assert (order_ok);
    end
  end

  // A departure that met an arrival or a buffered word in its bank
  always_comb begin
    if (rst_n) begin
      conflict_c : cover (u_mem.arrive_wait);
      buffered_leave_c : cover (dep.valid && past_valid[delay_i+1] && u_mem.buffer_valid);
    end
  end
`endif

endmodule
