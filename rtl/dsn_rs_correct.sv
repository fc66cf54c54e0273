// Turns the error lists of a decoded frame row into groups of 48 bit flips.
// A row drains from one bank while up to two decoded rows wait in others. Groups are read out
// by list slot and then by six-codeword lane group, and a group goes out only if it has a
// flip. The row flag and the counts follow once the last group has been accepted.
module dsn_rs_correct #(
    parameter type flip_t = dsn_fec_pkg::flip_t
) (
    input logic clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic load_i,
    input dsn_rs_pkg::rs_row_info_t row_info_i,
    input logic [dsn_rs_pkg::CODEWORDS-1:0] uncorrectable_i,
    input logic [dsn_rs_pkg::CODEWORDS-1:0][dsn_rs_pkg::ERROR_COUNT_W-1:0] error_count_i,
    input dsn_rs_pkg::symbol_t [dsn_rs_pkg::CODEWORDS-1:0][dsn_rs_pkg::RS_T-1:0] position_i,
    input dsn_rs_pkg::symbol_t [dsn_rs_pkg::CODEWORDS-1:0][dsn_rs_pkg::RS_T-1:0] value_i,
    output flip_t [dsn_rs_pkg::FIX_FLIPS-1:0] fix_o,
    output logic fix_valid_o,
    input logic fix_ready_i,
    output dsn_fec_pkg::rs_row_flag_t row_flag_o,
    output logic [dsn_rs_pkg::CORRECTED_COUNT_W-1:0] corrected_bytes_o,
    output logic [dsn_rs_pkg::CODEWORD_COUNT_W-1:0] uncorrectable_o,
    output logic busy_o
);

  import dsn_fec_pkg::*;
  import dsn_rs_pkg::*;

  localparam int unsigned LANE_GROUPS = (CODEWORDS + FIX_SYMBOLS - 1) / FIX_SYMBOLS;
  localparam int unsigned LANE_W = $clog2(CODEWORDS);
  localparam int unsigned SLOT_W = $clog2(RS_T);
  localparam int unsigned GROUP_W = $clog2(LANE_GROUPS);
  localparam int unsigned WORD_OFFSET_W = SYMBOL_W - QUARTER_W + 1;
  localparam int unsigned GROUP_COUNT_W = $clog2(FIX_SYMBOLS + 1);
  // Two rows may wait, so the drain can fall two row times behind
  localparam int unsigned PENDING_ROWS = 2;
  localparam int unsigned PENDING_PTR_W = $clog2(PENDING_ROWS);
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_ROWS + 1);

  typedef struct packed {
    logic                     valid;
    logic [LANE_W-1:0]        lane;
    logic [WORD_OFFSET_W-1:0] word_offset;
    logic [QUARTER_W-1:0]     quarter;
    symbol_t                  value;
  } entry_t;

  typedef struct packed {
    rs_row_info_t                                 info;
    logic [CODEWORDS-1:0]                         uncorrectable;
    logic [CODEWORDS-1:0][ERROR_COUNT_W-1:0]      count;
    logic [CODEWORDS-1:0][RS_T-1:0][SYMBOL_W-1:0] position;
    logic [CODEWORDS-1:0][RS_T-1:0][SYMBOL_W-1:0] value;
    logic [RS_T-1:0]                              slot_used;
    logic [WIN_ADDR_W:0]                          wrap_offset;
    logic [WIN_ADDR_W-1:0]                        wrapped_base;
  } bank_t;

  // Incoming row
  bank_t incoming;

  always_comb begin
    incoming.info          = row_info_i;
    incoming.uncorrectable = uncorrectable_i;
    incoming.count         = error_count_i;
    incoming.position      = position_i;
    incoming.value         = value_i;
    // a word offset at or past wrap_offset runs off the end of the window memory
    incoming.wrap_offset   = (WIN_ADDR_W + 1)'(WIN_WORDS) - {1'b0, row_info_i.base_addr};
    incoming.wrapped_base  = row_info_i.base_addr - WIN_ADDR_W'(WIN_WORDS);
    for (int unsigned s = 0; s < RS_T; s++) begin
      incoming.slot_used[s] = 1'b0;
      for (int unsigned lane = 0; lane < CODEWORDS; lane++) begin
        if (error_count_i[lane] > ERROR_COUNT_W'(s)) incoming.slot_used[s] = 1'b1;
      end
    end
  end

  // Active row and the rows waiting behind it
  logic                           active;
  logic   [  PENDING_COUNT_W-1:0] pending_count;
  logic   [    PENDING_PTR_W-1:0] pending_read;
  logic   [    PENDING_PTR_W-1:0] pending_write;
  logic                           pending_any;
  logic                           push;
  bank_t                          bank;
  bank_t  [     PENDING_ROWS-1:0] pending;
  logic                           issuing;
  logic   [           SLOT_W-1:0] slot;
  logic   [          GROUP_W-1:0] group;
  logic                           group_last;
  logic                           slot_last;
  logic                           stage_valid;
  entry_t [      FIX_SYMBOLS-1:0] stage_entry;
  logic                           stage_advance;
  logic                           stage_free;
  logic                           issue;
  logic                           output_free;
  logic                           row_done;
  logic                           active_free;
  logic                           start_pending;
  logic                           start_incoming;
  logic                           start;
  bank_t                          start_bank;
  logic   [CORRECTED_COUNT_W-1:0] corrected;
  logic   [    GROUP_COUNT_W-1:0] group_count;
  entry_t [      FIX_SYMBOLS-1:0] issue_entry;

  assign output_free    = !fix_valid_o || fix_ready_i;
  assign stage_advance  = stage_valid && output_free;
  assign stage_free     = !stage_valid || stage_advance;
  assign issue          = issuing && stage_free;
  assign group_last     = (group == GROUP_W'(LANE_GROUPS - 1));
  assign slot_last      = (slot == SLOT_W'(RS_T - 1)) || !bank.slot_used[slot+1'b1];
  assign row_done       = active && !issuing && !stage_valid && !fix_valid_o;
  assign active_free    = !active || row_done;
  assign pending_any    = (pending_count != '0);
  assign start_pending  = active_free && pending_any;
  assign start_incoming = active_free && !pending_any && load_i;
  assign start          = start_pending || start_incoming;
  assign start_bank     = start_pending ? pending[pending_read] : incoming;
  assign push           = load_i && !start_incoming;
  assign busy_o         = (pending_count == PENDING_COUNT_W'(PENDING_ROWS)) && !start_pending;

  always_comb begin
    for (int unsigned j = 0; j < FIX_SYMBOLS; j++) begin
      logic [  LANE_W:0] lane;
      logic [SYMBOL_W:0] offset;
      lane = (LANE_W + 1)'(FIX_SYMBOLS) * (LANE_W + 1)'(group) + (LANE_W + 1)'(j);
      offset = {1'b0, bank.position[lane[LANE_W-1:0]][slot]} +
          (SYMBOL_W + 1)'(row_phase(bank.info.frame_row));
      issue_entry[j].valid = (lane < (LANE_W + 1)'(CODEWORDS))
          && (bank.count[lane[LANE_W-1:0]] > ERROR_COUNT_W'(slot));
      issue_entry[j].lane = lane[LANE_W-1:0];
      issue_entry[j].word_offset = offset[SYMBOL_W:QUARTER_W];
      issue_entry[j].quarter = offset[QUARTER_W-1:0];
      issue_entry[j].value = bank.value[lane[LANE_W-1:0]][slot];
    end
  end

  always_ff @(posedge clk) begin
    if (start) bank <= start_bank;
    if (push) pending[pending_write] <= incoming;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active        <= 1'b0;
      pending_count <= '0;
      pending_read  <= '0;
      pending_write <= '0;
      issuing       <= 1'b0;
      slot          <= '0;
      group         <= '0;
      stage_valid   <= 1'b0;
      corrected     <= '0;
    end else begin
      if (push) pending_write <= pending_write + 1'b1;
      if (start_pending) pending_read <= pending_read + 1'b1;
      if (push && !start_pending) begin
        pending_count <= pending_count + 1'b1;
      end else if (start_pending && !push) begin
        pending_count <= pending_count - 1'b1;
      end
      if (start) begin
        active    <= 1'b1;
        issuing   <= start_bank.slot_used[0];
        slot      <= '0;
        group     <= '0;
        corrected <= '0;
      end else begin
        if (row_done) active <= 1'b0;
        if (stage_advance) begin
          corrected <= corrected + CORRECTED_COUNT_W'(group_count);
        end
        if (issue) begin
          if (group_last) begin
            group   <= '0;
            slot    <= slot + 1'b1;
            issuing <= !slot_last;
          end else begin
            group <= group + 1'b1;
          end
        end
      end
      if (issue) begin
        stage_valid <= 1'b1;
      end else if (stage_advance) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) stage_entry <= issue_entry;
  end

  always_comb begin
    group_count = '0;
    for (int unsigned j = 0; j < FIX_SYMBOLS; j++) begin
      group_count += GROUP_COUNT_W'(stage_entry[j].valid);
    end
  end

  // Window addresses and bit flips
  flip_t [FIX_FLIPS-1:0] flips;
  logic                  flips_any;

  always_comb begin
    flips_any = 1'b0;
    for (int unsigned j = 0; j < FIX_SYMBOLS; j++) begin
      logic [WIN_ADDR_W-1:0] addr;
      if ((WIN_ADDR_W + 1)'(stage_entry[j].word_offset) >= bank.wrap_offset) begin
        addr = bank.wrapped_base + WIN_ADDR_W'(stage_entry[j].word_offset);
      end else begin
        addr = bank.info.base_addr + WIN_ADDR_W'(stage_entry[j].word_offset);
      end
      for (int unsigned k = 0; k < SYMBOL_W; k++) begin
        flip_t flip;
        flip.valid          = stage_entry[j].valid && stage_entry[j].value[k];
        flip.addr           = addr;
        flip.bit_index      = {stage_entry[j].quarter, stage_entry[j].lane, 3'(k)};
        flips[SYMBOL_W*j+k] = flip;
        flips_any |= flip.valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_o <= 1'b0;
    end else if (output_free) begin
      fix_valid_o <= stage_valid && flips_any;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) fix_o <= flips;
  end

  // Row flag and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_flag_o        <= '0;
      corrected_bytes_o <= '0;
      uncorrectable_o   <= '0;
    end else begin
      row_flag_o.valid   <= row_done;
      row_flag_o.decoded <= 1'b1;
      if (row_done) begin
        logic [CODEWORD_COUNT_W-1:0] failed;
        failed = '0;
        for (int unsigned lane = 0; lane < CODEWORDS; lane++) begin
          failed += CODEWORD_COUNT_W'(bank.uncorrectable[lane]);
        end
        row_flag_o.frame_index   <= bank.info.frame_index;
        row_flag_o.frame_tag     <= bank.info.frame_tag;
        row_flag_o.frame_row     <= bank.info.frame_row;
        row_flag_o.uncorrectable <= bank.uncorrectable;
        corrected_bytes_o        <= corrected;
        uncorrectable_o          <= failed;
      end else begin
        corrected_bytes_o <= '0;
        uncorrectable_o   <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_fix_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_valid_o && !fix_ready_i |=> fix_valid_o && $stable(
      fix_o
  ));

  // One row drains while the next one waits
  a_no_row_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> !busy_o);

  a_slot_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
    active |-> ((bank.slot_used + 1'b1) & bank.slot_used) == '0);

`endif

endmodule
