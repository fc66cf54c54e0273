// Simulation run of the formal property wrappers with random stimulus
module dsn_formal_sim_tb;

  import dsn_fec_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned FORMAL_COMP_LEN = comp_len(DSN_CFG_FORMAL);
  localparam int unsigned FULL_COMP_LEN = comp_len(DSN_CFG_FULL);

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus, changed on the falling edge
  logic                                 rst_n;
  logic                                 sync_rst_n;
  bch_req_t                             request;
  logic                                 inject;
  logic     [      1:0]                 formal_count;
  logic     [      1:0]                 full_count;
  logic     [BCH_T-1:0][COMP_POS_W-1:0] formal_position;
  logic     [BCH_T-1:0][COMP_POS_W-1:0] full_position;

  dsn_reset_sync_props #(
      .STAGES(2)
  ) u_sync_two (
      .clk  (clk),
      .rst_n(sync_rst_n)
  );

  dsn_reset_sync_props #(
      .STAGES(3)
  ) u_sync_three (
      .clk  (clk),
      .rst_n(sync_rst_n)
  );

  dsn_bch_decoder_props #(
      .CFG(DSN_CFG_FORMAL)
  ) u_decoder_formal (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_i           (request),
      .inject_i        (inject),
      .error_count_i   (formal_count),
      .error_position_i(formal_position)
  );

  dsn_bch_decoder_props #(
      .CFG(DSN_CFG_FULL)
  ) u_decoder_full (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_i           (request),
      .inject_i        (inject),
      .error_count_i   (full_count),
      .error_position_i(full_position)
  );

  logic              fifo_push_valid;
  logic [WORD_W-1:0] fifo_push_data;
  logic              fifo_pop;

  dsn_tx_client_fifo_props #(
      .DEPTH   (8),
      .PREFETCH(4)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(fifo_push_valid),
      .push_data_i (fifo_push_data),
      .pop_i       (fifo_pop)
  );

  // Distinct positions below a length
  function automatic logic [BCH_T-1:0][COMP_POS_W-1:0] pick_positions(int unsigned length);
    logic [BCH_T-1:0][COMP_POS_W-1:0] position;
    for (int unsigned i = 0; i < BCH_T; i++) begin
      logic unique_position;
      do begin
        position[i] = COMP_POS_W'($urandom_range(length - 1));
        unique_position = 1'b1;
        for (int unsigned j = 0; j < i; j++) begin
          if (position[j] == position[i]) begin
            unique_position = 1'b0;
          end
        end
      end while (!unique_position);
    end
    return position;
  endfunction

  // Response tallies, so a run that never decodes anything fails
  int unsigned formal_corrected;
  int unsigned formal_injected;
  int unsigned full_corrected;
  int unsigned full_injected;
  int unsigned fifo_pops;

  task automatic tally(input bch_resp_t response, input logic injected, ref int unsigned corrected,
                       ref int unsigned corrected_injected);
    if (response.valid && response.status == DEC_CORRECTED) begin
      corrected++;
      if (injected) begin
        corrected_injected++;
      end
    end
  endtask

  initial begin
    formal_corrected = 0;
    formal_injected = 0;
    full_corrected = 0;
    full_injected = 0;
    fifo_pops = 0;
    rst_n = 1'b0;
    sync_rst_n = 1'b0;
    request = '0;
    inject = 1'b0;
    formal_count = '0;
    full_count = '0;
    formal_position = '0;
    full_position = '0;
    fifo_push_valid = 1'b0;
    fifo_push_data = '0;
    fifo_pop = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      tally(u_decoder_formal.response, u_decoder_formal.history_inject[BCH_LATENCY-1],
            formal_corrected, formal_injected);
      tally(u_decoder_full.response, u_decoder_full.history_inject[BCH_LATENCY-1], full_corrected,
            full_injected);

      // Resets, rare for the decoder and frequent for the synchronizer
      if (cycle < 3) begin
        rst_n = 1'b0;
      end else if ($urandom_range(4999) == 0) begin
        rst_n = 1'b0;
      end else if (!rst_n && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
      end
      sync_rst_n = ($urandom_range(7) == 0) ? ~sync_rst_n : sync_rst_n;

      // Requests: random states, zero states and injected patterns
      request.valid = $urandom_range(3) != 0;
      request.tag = DEC_TAG_W'($urandom);
      request.syndrome = BCH_SYN_W'({$urandom, $urandom});
      request.parity = 2'($urandom);
      if ($urandom_range(15) == 0) begin
        request.syndrome = '0;
        request.parity   = '0;
      end
      inject = $urandom_range(1) == 0;
      formal_position = pick_positions(FORMAL_COMP_LEN);
      full_position = pick_positions(FULL_COMP_LEN);
      // FIFO words carry their sequence number, pops only with a head
      fifo_push_valid = $urandom_range(2) != 0;
      fifo_push_data = WORD_W'(u_fifo.push_count);
      fifo_pop = u_fifo.head_valid && $urandom_range(3) != 0;
      fifo_pops += 32'(fifo_pop);

      formal_count = 2'($urandom_range(DSN_CFG_FORMAL.t));
      full_count   = 2'($urandom_range(DSN_CFG_FULL.t));
    end

    $display("formal size: %0d corrected, %0d of them injected", formal_corrected, formal_injected);
    $display("full size: %0d corrected, %0d of them injected", full_corrected, full_injected);
    $display("client FIFO: %0d pops", fifo_pops);
    if (formal_injected == 0 || full_injected == 0 || formal_corrected == formal_injected
        || fifo_pops == 0) begin
      $error("formal wrappers: stimulus did not reach corrected responses");
    end
    $finish;
  end

endmodule
