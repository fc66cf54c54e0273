// Receive window memory: 2,560 words in 10 banks of two 256 x 256 macros, with a 256 x 32
// macro per bank for each word's frame fields and arrival time. Words are written as they
// arrive and read out exactly L cycles later, or early when the next arrival would overwrite
// them. Data flips are applied as read-modify-writes on the macros that the arrival write and
// the departure read leave free in each cycle.
module dsn_window_memory
  import dsn_fec_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type rx_word_t = dsn_fec_pkg::rx_word_t,
    parameter type dep_word_t = dsn_fec_pkg::dep_word_t,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    localparam int unsigned TIME_W = latency_width(CFG),
    localparam int unsigned GROUP_FLIPS = CFG.lanes * CFG.t
) (
    input  logic                          clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic        [     TIME_W-1:0] latency_i,
    // The address and the flush are checked only, the window counts its own positions
    // verilator lint_off UNUSEDSIGNAL
    input  rx_word_t                      word_i,
    // verilator lint_on UNUSEDSIGNAL
    // word_i.valid two cycles ahead
    input  logic                          arrival_ahead_i,
    output dep_word_t                     dep_o,
    input  flip_t       [GROUP_FLIPS-1:0] sc_flip_i,
    input  logic                          sc_flip_valid_i,
    output logic                          sc_flip_ready_o,
    input  flip_t       [GROUP_FLIPS-1:0] rs_flip_i,
    input  logic                          rs_flip_valid_i,
    output logic                          rs_flip_ready_o,
    output logic                          sc_flips_idle_o,
    output flip_count_t                   flip_count_o,
    output logic                          early_o
);

  localparam int unsigned ROWS = win_rows(CFG);
  localparam int unsigned WORDS = win_words(CFG);
  localparam int unsigned BANKS = WORDS / ROWS;
  localparam int unsigned WORD_BITS = CFG.word_width;
  localparam int unsigned INDEX_W = $clog2(frame_words(CFG));
  localparam int unsigned FRAME_W = $clog2(CFG.mf_frames);
  localparam int unsigned MACROS = 2 * BANKS;
  localparam int unsigned HALF_W = WORD_BITS / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned FLIP_QUEUE_DEPTH = 64;
  localparam int unsigned FLIP_LANES = (GROUP_FLIPS < 16) ? GROUP_FLIPS : 16;
  localparam int unsigned FLIP_POPS = 4;
  localparam int unsigned FLIP_GROUPS = 4;
  // Departure read to dep_o: one cycle in the macro, one in the output register
  localparam int unsigned READ_LEAD = 2;
  localparam int unsigned MACRO_COUNT_W = $clog2(HALF_W) + 1;
  localparam int unsigned SUM_W = MACRO_COUNT_W + $clog2(MACROS);
  localparam int unsigned RESIDUE_W = 20;
  localparam int unsigned OUT_COUNT_W = $bits(flip_count_o.ones);
  localparam int unsigned RESIDENT_W = $clog2(WORDS + 1);
  localparam int unsigned HALF_W_BITS = $clog2(HALF_W);

  typedef struct packed {
    logic               mode_unknown;
    fec_mode_e          mode;
    logic               mf_locked;
    logic [FRAME_W-1:0] frame_index;
    logic [INDEX_W-1:0] word_index;
    logic [TIME_W-1:0]  arrival;
  } meta_t;

  localparam int unsigned META_W = $bits(meta_t);

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } place_t;

  function automatic place_t next_place(place_t place);
    place_t next;
    next = place;
    if (place.bank == BANK_W'(BANKS - 1)) begin
      next.bank = '0;
      next.row  = place.row + 1'b1;
    end else begin
      next.bank = place.bank + 1'b1;
    end
    return next;
  endfunction

  // Timing
  logic [TIME_W-1:0] now;
  logic [TIME_W-1:0] lookup;
  logic              due;

  dsn_window_departure #(
      .LEAD(READ_LEAD),
      .TIME_W(TIME_W),
      .MIN_LATENCY(latency_min(CFG)),
      .DEFAULT_LATENCY(latency_default(CFG))
  ) u_departure (
      .clk(clk),
      .rst_n(rst_n),
      .latency_i(latency_i),
      .arrival_i(word_i.valid),
      .now_o(now),
      .lookup_o(lookup),
      .due_o(due)
  );

  // Positions and occupancy
  place_t                  arrive_at;
  place_t                  depart_at;
  logic   [RESIDENT_W-1:0] resident;
  logic   [RESIDENT_W-1:0] early_pending;
  logic                    timed;
  logic                    skip;
  logic                    overwrite;
  logic                    depart;

  // Occupancy counts each word two cycles before it arrives, in step with the departure
  // reads. A word pushed out by a full window is then read in time to leave in the cycle
  // that the word replacing it arrives.
  assign timed     = due && early_pending == '0;
  assign skip      = due && early_pending != '0;
  assign overwrite = arrival_ahead_i && resident == RESIDENT_W'(WORDS) && !timed;
  assign depart    = timed || overwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_at     <= '0;
      depart_at     <= '0;
      resident      <= '0;
      early_pending <= '0;
    end else begin
      if (word_i.valid) begin
        arrive_at <= next_place(arrive_at);
      end
      if (depart) begin
        depart_at <= next_place(depart_at);
      end
      resident      <= resident + RESIDENT_W'(arrival_ahead_i) - RESIDENT_W'(depart);
      early_pending <= early_pending + RESIDENT_W'(overwrite) - RESIDENT_W'(skip);
    end
  end

  // Arrival writes, the departure read wins a bank and the arrival waits a cycle
  meta_t                  arrive_meta;
  logic                   buffer_valid;
  place_t                 buffer_at;
  logic   [WORD_BITS-1:0] buffer_data;
  meta_t                  buffer_meta;
  logic                   buffer_write;
  logic                   arrive_write;
  logic                   arrive_wait;

  always_comb begin
    arrive_meta              = '0;
    arrive_meta.mode         = word_i.mode;
    arrive_meta.mode_unknown = word_i.mode_unknown;
    arrive_meta.mf_locked    = word_i.mf_locked;
    arrive_meta.frame_index  = word_i.frame_index;
    arrive_meta.word_index   = word_i.word_index;
    arrive_meta.arrival      = now;
  end

  assign buffer_write = buffer_valid && !(depart && depart_at.bank == buffer_at.bank);
  assign arrive_wait  = word_i.valid && depart && depart_at.bank == arrive_at.bank;
  assign arrive_write = word_i.valid && !arrive_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid <= 1'b0;
      buffer_at    <= '0;
    end else begin
      if (arrive_wait) begin
        buffer_valid <= 1'b1;
        buffer_at    <= arrive_at;
      end else if (buffer_write) begin
        buffer_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_wait) begin
      buffer_data <= word_i.data;
      buffer_meta <= arrive_meta;
    end
  end

  // Flips
  logic [MACROS-1:0][FLIP_LANES-1:0]                  push;
  logic [MACROS-1:0][FLIP_LANES-1:0][      ROW_W-1:0] push_row;
  logic [MACROS-1:0][FLIP_LANES-1:0][HALF_W_BITS-1:0] push_bit;
  logic                                               push_sc;
  logic [MACROS-1:0]                                  queue_room;
  logic                                               input_sc_idle;

  dsn_window_flip_in #(
      .CFG(CFG),
      .flip_t(flip_t),
      .MACROS(MACROS),
      .LANES(FLIP_LANES),
      .GROUPS(FLIP_GROUPS)
  ) u_flip_in (
      .clk(clk),
      .rst_n(rst_n),
      .sc_flip_i(sc_flip_i),
      .sc_valid_i(sc_flip_valid_i),
      .sc_ready_o(sc_flip_ready_o),
      .rs_flip_i(rs_flip_i),
      .rs_valid_i(rs_flip_valid_i),
      .rs_ready_o(rs_flip_ready_o),
      .push_o(push),
      .push_row_o(push_row),
      .push_bit_o(push_bit),
      .push_sc_o(push_sc),
      .room_i(queue_room),
      .sc_idle_o(input_sc_idle)
  );

  // Banks
  logic [ BANKS-1:0]                    bank_read;
  logic [ BANKS-1:0]                    bank_write;
  logic [ BANKS-1:0][        ROW_W-1:0] bank_row;
  logic [ BANKS-1:0][    WORD_BITS-1:0] bank_wdata;
  logic [ BANKS-1:0][       META_W-1:0] bank_wmeta;
  logic [ BANKS-1:0][    WORD_BITS-1:0] bank_rdata;
  logic [ BANKS-1:0][       META_W-1:0] bank_rmeta;

  logic [MACROS-1:0]                    macro_free;
  logic [MACROS-1:0]                    rmw_ce;
  logic [MACROS-1:0]                    rmw_we;
  logic [MACROS-1:0][        ROW_W-1:0] rmw_addr;
  logic [MACROS-1:0][       HALF_W-1:0] rmw_wdata;
  logic [MACROS-1:0]                    rmw_sc_idle;
  logic [MACROS-1:0][MACRO_COUNT_W-1:0] macro_ones;
  logic [MACROS-1:0][MACRO_COUNT_W-1:0] macro_zeros;
  logic [MACROS-1:0][MACRO_COUNT_W-1:0] macro_pairs;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b] = depart && depart_at.bank == BANK_W'(b);
      bank_write[b] = (buffer_write && buffer_at.bank == BANK_W'(b))
          || (arrive_write && arrive_at.bank == BANK_W'(b));
      bank_row[b] = depart_at.row;
      bank_wdata[b] = word_i.data;
      bank_wmeta[b] = arrive_meta;
      if (buffer_write && buffer_at.bank == BANK_W'(b)) begin
        bank_row[b]   = buffer_at.row;
        bank_wdata[b] = buffer_data;
        bank_wmeta[b] = buffer_meta;
      end else if (arrive_write && arrive_at.bank == BANK_W'(b)) begin
        bank_row[b] = arrive_at.row;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dsn_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(META_W)
    ) u_meta (
        .clk(clk),
        .ce_i(bank_read[b] || bank_write[b]),
        .we_i(bank_write[b]),
        .addr_i(bank_row[b]),
        .wdata_i(bank_wmeta[b]),
        .rdata_o(bank_rmeta[b])
    );

    for (genvar h = 0; h < 2; h++) begin : g_half
      localparam int unsigned M = 2 * b + h;
      logic [HALF_W-1:0] rdata;

      assign macro_free[M] = !bank_read[b] && !bank_write[b];

      dsn_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(HALF_W)
      ) u_data (
          .clk(clk),
          .ce_i(bank_read[b] || bank_write[b] || rmw_ce[M]),
          .we_i(bank_write[b] || (macro_free[M] && rmw_we[M])),
          .addr_i(macro_free[M] ? rmw_addr[M] : bank_row[b]),
          .wdata_i(macro_free[M] ? rmw_wdata[M] : bank_wdata[b][h*HALF_W+:HALF_W]),
          .rdata_o(rdata)
      );

      assign bank_rdata[b][h*HALF_W+:HALF_W] = rdata;

      dsn_window_rmw #(
          .DEPTH (FLIP_QUEUE_DEPTH),
          .PUSHES(FLIP_LANES),
          .POPS  (FLIP_POPS),
          .ROWS  (ROWS),
          .WIDTH (HALF_W)
      ) u_rmw (
          .clk(clk),
          .rst_n(rst_n),
          .push_i(push[M]),
          .push_row_i(push_row[M]),
          .push_bit_i(push_bit[M]),
          .push_sc_i(push_sc),
          .room_o(queue_room[M]),
          .free_i(macro_free[M]),
          .ce_o(rmw_ce[M]),
          .we_o(rmw_we[M]),
          .addr_o(rmw_addr[M]),
          .wdata_o(rmw_wdata[M]),
          .rdata_i(rdata),
          .ones_o(macro_ones[M]),
          .zeros_o(macro_zeros[M]),
          .pairs_o(macro_pairs[M]),
          .sc_idle_o(rmw_sc_idle[M]),
          .access_i(bank_read[b] || bank_write[b]),
          .access_row_i(bank_row[b])
      );
    end
  end

  // Departure output
  logic                  read_valid;
  logic                  read_early;
  logic  [   BANK_W-1:0] read_bank;
  logic  [   TIME_W-1:0] read_lookup;
  meta_t                 read_meta;

  logic  [WORD_BITS-1:0] read_data;

  always_comb begin
    read_data = '0;
    read_meta = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (read_bank == BANK_W'(b)) begin
        read_data = bank_rdata[b];
        read_meta = meta_t'(bank_rmeta[b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      read_early  <= 1'b0;
      read_bank   <= '0;
      read_lookup <= '0;
      early_o     <= 1'b0;
    end else begin
      read_valid  <= depart;
      read_early  <= overwrite;
      read_bank   <= depart_at.bank;
      read_lookup <= lookup;
      early_o     <= overwrite;
    end
  end

  logic                  out_valid;
  logic                  out_early;
  logic  [WORD_BITS-1:0] out_data;
  // The arrival time stops at the read stage
  // verilator lint_off UNUSEDSIGNAL
  meta_t                 out_meta;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_early <= 1'b0;
      out_meta  <= '0;
    end else begin
      out_valid <= read_valid;
      out_early <= read_early;
      if (read_valid) begin
        out_meta <= read_meta;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data <= read_data;
  end

  always_comb begin
    dep_o              = '0;
    dep_o.valid        = out_valid;
    dep_o.data         = out_data;
    dep_o.word_index   = out_meta.word_index;
    dep_o.frame_index  = out_meta.frame_index;
    dep_o.mf_locked    = out_meta.mf_locked;
    dep_o.mode         = out_meta.mode;
    dep_o.mode_unknown = out_meta.mode_unknown;
    dep_o.early        = out_early;
  end

  // Flip counts, paid out at most 63 a cycle so that no flip is lost in the narrow field
  logic [      SUM_W-1:0] sum_ones;
  logic [      SUM_W-1:0] sum_zeros;
  logic [      SUM_W-1:0] sum_pairs;
  logic [  RESIDUE_W-1:0] residue_ones;
  logic [  RESIDUE_W-1:0] residue_zeros;
  logic [  RESIDUE_W-1:0] total_ones;
  logic [  RESIDUE_W-1:0] total_zeros;
  logic [OUT_COUNT_W-1:0] pay_ones;
  logic [OUT_COUNT_W-1:0] pay_zeros;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_ones  <= '0;
      sum_zeros <= '0;
      sum_pairs <= '0;
    end else begin
      sum_ones  <= add_counts(macro_ones);
      sum_zeros <= add_counts(macro_zeros);
      sum_pairs <= add_counts(macro_pairs);
    end
  end

  function automatic logic [SUM_W-1:0] add_counts(logic [MACROS-1:0][MACRO_COUNT_W-1:0] counts);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int m = 0; m < MACROS; m++) begin
      total = total + SUM_W'(counts[m]);
    end
    return total;
  endfunction

  assign total_ones = residue_ones + RESIDUE_W'(sum_ones) + RESIDUE_W'(sum_pairs);
  assign total_zeros = residue_zeros + RESIDUE_W'(sum_zeros) + RESIDUE_W'(sum_pairs);
  assign pay_ones = (total_ones > RESIDUE_W'({OUT_COUNT_W{1'b1}})) ? '1 : OUT_COUNT_W'(total_ones);
  assign pay_zeros   = (total_zeros > RESIDUE_W'({OUT_COUNT_W{1'b1}})) ? '1
      : OUT_COUNT_W'(total_zeros);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_ones  <= '0;
      residue_zeros <= '0;
      flip_count_o  <= '0;
    end else begin
      residue_ones       <= total_ones - RESIDUE_W'(pay_ones);
      residue_zeros      <= total_zeros - RESIDUE_W'(pay_zeros);
      flip_count_o.ones  <= pay_ones;
      flip_count_o.zeros <= pay_zeros;
    end
  end

  // Staircase flips only, RS corrections keep their own timing
  assign sc_flips_idle_o = input_sc_idle && (&rmw_sc_idle);

`ifndef SYNTHESIS
  a_addr_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_i.valid |-> 32'(word_i.addr) == 32'(arrive_at.row) * BANKS + 32'(arrive_at.bank));

  a_bank_conflict_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(buffer_write && arrive_write && buffer_at.bank == arrive_at.bank)
      && !(depart && buffer_write && depart_at.bank == buffer_at.bank)
      && !(depart && arrive_write && depart_at.bank == arrive_at.bank));

  a_buffer_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_wait |-> !buffer_valid || buffer_write);

  a_departure_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) depart |-> resident != '0);

  a_resident_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(resident) <= WORDS);

  a_departure_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_early |-> read_meta.arrival == read_lookup);

  a_early_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dep_o.early |-> dep_o.valid);

  a_residue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !total_ones[RESIDUE_W-1]
      && !total_zeros[RESIDUE_W-1]);

  a_no_flip_to_absent_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_flip_valid_i && sc_flip_ready_o |-> flips_resident(
      sc_flip_i
  ));

  a_no_rs_flip_to_absent_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_flip_valid_i && rs_flip_ready_o |-> flips_resident(
      rs_flip_i
  ));

  function automatic logic flips_resident(flip_t [GROUP_FLIPS-1:0] flips);
    int unsigned oldest;
    int unsigned distance;
    oldest = 32'(depart_at.row) * BANKS + 32'(depart_at.bank);
    for (int i = 0; i < GROUP_FLIPS; i++) begin
      if (flips[i].valid) begin
        distance = (32'(flips[i].addr) + WORDS - oldest) % WORDS;
        if (distance >= 32'(resident)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
