// RS(255,239) decoder for the 16 interleaved codewords of each frame row in RS mode.
// Syndromes are taken as the words arrive, then every codeword has its own
// Berlekamp-Massey and Chien-Forney lane, all 16 in lockstep, so one row is in each stage
// at a time. Corrections go to the window memory as bit flips at stored word addresses.
module dsn_rs_decoder #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter type word_t = dsn_fec_pkg::rx_word_t,
    parameter type flip_t = dsn_fec_pkg::flip_t
) (
    input  logic                                                          clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  word_t                                                         in_i,
    input  logic                      [      dsn_fec_pkg::WIN_ADDR_W-1:0] in_addr_i,
    output flip_t                     [        dsn_rs_pkg::FIX_FLIPS-1:0] fix_o,
    output logic                                                          fix_valid_o,
    input  logic                                                          fix_ready_i,
    output dsn_fec_pkg::rs_row_flag_t                                     row_flag_o,
    output logic                      [dsn_rs_pkg::CORRECTED_COUNT_W-1:0] corrected_bytes_o,
    output logic                      [ dsn_rs_pkg::CODEWORD_COUNT_W-1:0] uncorrectable_o
);

  import dsn_fec_pkg::*;
  import dsn_rs_pkg::*;

  // Bound from a row's last word to its flag
  localparam longint unsigned ROW_DEADLINE = 512;

  if (CFG.rs_enable) begin : g_codec
    logic                                             syndrome_valid;
    syndrome_set_t                                    syndrome;
    rs_row_info_t                                     syndrome_info;
    logic          [CODEWORDS-1:0]                    bm_done;
    symbol_t       [CODEWORDS-1:0][           RS_T:0] locator;
    symbol_t       [CODEWORDS-1:0][         RS_T-1:0] evaluator;
    logic          [CODEWORDS-1:0][ERROR_COUNT_W-1:0] length;
    logic          [CODEWORDS-1:0]                    length_fail;
    logic          [CODEWORDS-1:0]                    chien_done;
    logic          [CODEWORDS-1:0]                    uncorrectable;
    logic          [CODEWORDS-1:0][ERROR_COUNT_W-1:0] error_count;
    symbol_t       [CODEWORDS-1:0][         RS_T-1:0] position;
    symbol_t       [CODEWORDS-1:0][         RS_T-1:0] value;
    rs_row_info_t                                     bm_info;
    rs_row_info_t                                     chien_info;
    logic                                             correct_busy;
    logic                                             correct_load;

    dsn_rs_syndrome #(
        .word_t(word_t)
    ) u_syndrome (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_i            (in_i),
        .in_addr_i       (in_addr_i),
        .syndrome_valid_o(syndrome_valid),
        .syndrome_o      (syndrome),
        .row_info_o      (syndrome_info)
    );

    // Row context per stage
    always_ff @(posedge clk) begin
      if (syndrome_valid) bm_info <= syndrome_info;
      if (bm_done[0]) chien_info <= bm_info;
    end

    // A row whose last word arrived before a flush is still decoded and corrected, since its
    // words stay in the window until they depart
    assign correct_load = chien_done[0];

    for (genvar c = 0; c < CODEWORDS; c++) begin : g_lane
      dsn_rs_bm u_bm (
          .clk          (clk),
          .rst_n        (rst_n),
          .start_i      (syndrome_valid),
          .syndrome_i   (syndrome[c]),
          .done_o       (bm_done[c]),
          .locator_o    (locator[c]),
          .evaluator_o  (evaluator[c]),
          .length_o     (length[c]),
          .length_fail_o(length_fail[c])
      );

      dsn_rs_chien u_chien (
          .clk            (clk),
          .rst_n          (rst_n),
          .start_i        (bm_done[c]),
          .locator_i      (locator[c]),
          .evaluator_i    (evaluator[c]),
          .length_i       (length[c]),
          .length_fail_i  (length_fail[c]),
          .done_o         (chien_done[c]),
          .uncorrectable_o(uncorrectable[c]),
          .error_count_o  (error_count[c]),
          .position_o     (position[c]),
          .value_o        (value[c])
      );
    end

    dsn_rs_correct #(
        .flip_t(flip_t)
    ) u_correct (
        .clk              (clk),
        .rst_n            (rst_n),
        .load_i           (correct_load),
        .row_info_i       (chien_info),
        .uncorrectable_i  (uncorrectable),
        .error_count_i    (error_count),
        .position_i       (position),
        .value_i          (value),
        .fix_o            (fix_o),
        .fix_valid_o      (fix_valid_o),
        .fix_ready_i      (fix_ready_i),
        .row_flag_o       (row_flag_o),
        .corrected_bytes_o(corrected_bytes_o),
        .uncorrectable_o  (uncorrectable_o),
        .busy_o           (correct_busy)
    );

`ifndef SYNTHESIS
    // Row end times, oldest first
    longint unsigned cycle;
    longint unsigned row_end_cycle[$];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycle <= 0;
        row_end_cycle.delete();
      end else begin
        cycle <= cycle + 1;
        if (syndrome_valid) row_end_cycle.push_back(cycle);
        if (row_flag_o.valid && row_end_cycle.size() != 0) void'(row_end_cycle.pop_front());
      end
    end

    a_lanes_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bm_done == '0 || bm_done == '1) && (chien_done == '0 || chien_done == '1));

    // The syndrome result comes three cycles after the row's last word
    a_row_deadline :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_flag_o.valid |-> row_end_cycle.size() != 0
          && cycle - row_end_cycle[0] + 3 <= ROW_DEADLINE);

    a_no_row_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) correct_load |-> !correct_busy);

    a_fix_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      fix_valid_o && !fix_ready_i |=> fix_valid_o && $stable(
        fix_o
    ));
`endif
  end else begin : g_no_codec
    // The top builds this unit only with the RS codec
    $error("dsn_rs_decoder needs CFG.rs_enable");
  end

endmodule
