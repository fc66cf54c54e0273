// Transmit client FIFO of 256 words in two single-port banks, even and odd addresses.
// A read always gets its bank. A write that meets the read on one bank waits a cycle in
// a skid register, which never needs a second entry because reads and writes each
// alternate banks. Read data land in a small prefetch FIFO of flops, which is the head.
module dsn_tx_client_fifo #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned PREFETCH = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                           push_valid_i,
    output logic                           push_ready_o,
    input  logic [dsn_fec_pkg::WORD_W-1:0] push_data_i,
    input  logic                           pop_i,
    output logic                           head_valid_o,
    output logic [dsn_fec_pkg::WORD_W-1:0] head_data_o,
    output logic [            LEVEL_W-1:0] settled_o
);

  import dsn_fec_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACROS_PER_BANK = WORD_W / MACRO_W;
  localparam int unsigned PF_PTR_W = $clog2(PREFETCH);
  localparam int unsigned PF_COUNT_W = $clog2(PREFETCH + 1);

  // Pointers carry a wrap bit, bit 0 picks the bank
  logic [     PTR_W-1:0]                  write_ptr;
  logic [     PTR_W-1:0]                  read_ptr;
  logic [   LEVEL_W-1:0]                  level;
  logic                                   ready_q;

  logic                                   push;
  logic                                   push_bank;
  logic                                   read_issue;
  logic                                   read_bank;
  logic                                   readable;
  logic                                   prefetch_room;

  // Skid register for a write that lost its bank
  logic                                   skid_valid;
  logic [     PTR_W-1:0]                  skid_ptr;
  logic [    WORD_W-1:0]                  skid_data;
  logic                                   skid_write;
  logic                                   push_direct;
  logic                                   push_to_skid;

  // Prefetch FIFO
  logic [    WORD_W-1:0]                  prefetch          [PREFETCH];
  logic [  PF_PTR_W-1:0]                  pf_write_ptr;
  logic [  PF_PTR_W-1:0]                  pf_read_ptr;
  logic [PF_COUNT_W-1:0]                  pf_count;
  logic                                   read_pending;
  logic                                   read_pending_bank;
  logic                                   pop;

  logic [     BANKS-1:0]                  bank_ce;
  logic [     BANKS-1:0]                  bank_we;
  logic [     BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [     BANKS-1:0][     WORD_W-1:0] bank_wdata;
  logic [     BANKS-1:0][     WORD_W-1:0] bank_rdata;

  assign push = push_valid_i && ready_q;
  assign push_bank = write_ptr[0];
  assign push_ready_o = ready_q;

  // Read side
  assign pop = pop_i && head_valid_o;
  assign prefetch_room = (32'(pf_count) + 32'(read_pending)) < PREFETCH;
  assign readable = (read_ptr != write_ptr) && !(skid_valid && (skid_ptr == read_ptr));
  assign read_issue = prefetch_room && readable;
  assign read_bank = read_ptr[0];

  // Write side, the read has the bank first
  assign skid_write = skid_valid && !(read_issue && (read_bank == skid_ptr[0]));
  assign push_direct = push && !(read_issue && (read_bank == push_bank))
      && !(skid_write && (skid_ptr[0] == push_bank));
  assign push_to_skid = push && !push_direct;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_ce[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = push_data_i;
      if (read_issue && (32'(read_bank) == b)) begin
        bank_ce[b]   = 1'b1;
        bank_addr[b] = read_ptr[1+:BANK_ADDR_W];
      end else if (skid_write && (32'(skid_ptr[0]) == b)) begin
        bank_ce[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = skid_ptr[1+:BANK_ADDR_W];
        bank_wdata[b] = skid_data;
      end else if (push_direct && (32'(push_bank) == b)) begin
        bank_ce[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_ptr[1+:BANK_ADDR_W];
      end
    end
  end

  // Banks, each as wide macros side by side
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar m = 0; m < MACROS_PER_BANK; m++) begin : g_macro
      dsn_ram_sp #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_W)
      ) u_ram (
          .clk(clk),
          .ce_i(bank_ce[b]),
          .we_i(bank_we[b]),
          .addr_i(MACRO_ADDR_W'(bank_addr[b])),
          .wdata_i(bank_wdata[b][m*MACRO_W+:MACRO_W]),
          .rdata_o(bank_rdata[b][m*MACRO_W+:MACRO_W])
      );
    end
  end

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      level      <= '0;
      ready_q    <= 1'b0;
      skid_valid <= 1'b0;
      skid_ptr   <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end
      level   <= level + LEVEL_W'(push) - LEVEL_W'(pop);
      ready_q <= (level + LEVEL_W'(push) - LEVEL_W'(pop)) < LEVEL_W'(DEPTH);
      if (push_to_skid) begin
        skid_valid <= 1'b1;
        skid_ptr   <= write_ptr;
      end else if (skid_write) begin
        skid_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_to_skid) begin
      skid_data <= push_data_i;
    end
  end

  // Prefetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending      <= 1'b0;
      read_pending_bank <= 1'b0;
      pf_write_ptr      <= '0;
      pf_read_ptr       <= '0;
      pf_count          <= '0;
    end else begin
      read_pending      <= read_issue;
      read_pending_bank <= read_bank;
      if (read_pending) begin
        pf_write_ptr <= (32'(pf_write_ptr) == PREFETCH - 1) ? '0 : pf_write_ptr + 1'b1;
      end
      if (pop) begin
        pf_read_ptr <= (32'(pf_read_ptr) == PREFETCH - 1) ? '0 : pf_read_ptr + 1'b1;
      end
      pf_count <= pf_count + PF_COUNT_W'(read_pending) - PF_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      prefetch[pf_write_ptr] <= bank_rdata[read_pending_bank];
    end
  end

  assign head_valid_o = pf_count != '0;
  assign head_data_o = prefetch[pf_read_ptr];

  // Words a frame may promise: all but one still in the skid
  assign settled_o = level - LEVEL_W'(skid_valid);

`ifndef SYNTHESIS
  logic [PTR_W-1:0] stored;

  assign stored = write_ptr - read_ptr;

  initial begin
    assert (DEPTH % BANKS == 0 && BANK_DEPTH <= MACRO_DEPTH)
    else $error("FIFO depth must split into two banks of at most one macro depth");
    assert (PREFETCH == (1 << PF_PTR_W))
    else $error("prefetch depth must be a power of two");
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready_o);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level < LEVEL_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> head_valid_o);

  a_level_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(level) == 32'(stored) + 32'(pf_count) + 32'(read_pending));

  // A push must find its bank or the skid free
  a_skid_single :
  assert property (@(posedge clk) disable iff (!rst_n) push_to_skid |-> !skid_valid || skid_write);

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pf_count) <= PREFETCH);

  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(read_issue && skid_write && (read_bank == skid_ptr[0])));
`endif

endmodule
