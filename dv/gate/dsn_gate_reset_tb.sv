// From-X reset check of the synthesized top
`timescale 1ns / 1ps

module dsn_gate_reset_tb;

  localparam int WordW = 512;
  localparam int ResetCycles = 4;
  localparam int SyncEdges = 2;
  localparam int IdleCycles = 64;
  // Lock on the looped-back line plus the receive latency, with margin
  localparam int ReceiveCycles = 4000;
  localparam logic [31:0] IdValue = 32'hD5EC_0100;
  localparam logic [11:0] IdAddress = 12'h000;
  localparam logic [11:0] BuildAddress = 12'h004;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rx_line_valid = 1'b0;
  logic [WordW-1:0] rx_line_data = '0;
  logic rx_client_tvalid;
  logic [WordW-1:0] rx_client_tdata;
  logic rx_client_tlast;
  logic [3:0] rx_client_tuser;
  logic tx_client_tvalid = 1'b0;
  logic tx_client_tready;
  logic [WordW-1:0] tx_client_tdata = '0;
  logic tx_line_ready = 1'b1;
  logic tx_line_valid;
  logic [WordW-1:0] tx_line_data;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic line_taken;
  logic [WordW-1:0] line_word;
  int line_words;
  int client_words;
  int traffic_cycles;
  int cycle;
  int last_unknown;
  int errors;
  bit checking;

  always #1.5625 clk = ~clk;

  dsn_fec u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode_i       (1'b0),
      .rx_line_valid_i   ({3'b000, rx_line_valid}),
      .rx_line_data_i    (rx_line_data),
      .rx_client_tvalid_o(rx_client_tvalid),
      .rx_client_tdata_o (rx_client_tdata),
      .rx_client_tlast_o (rx_client_tlast),
      .rx_client_tuser_o (rx_client_tuser),
      .tx_client_tvalid_i(tx_client_tvalid),
      .tx_client_tready_o(tx_client_tready),
      .tx_client_tdata_i (tx_client_tdata),
      .tx_line_ready_i   (tx_line_ready),
      .tx_line_valid_o   (tx_line_valid),
      .tx_line_data_o    (tx_line_data),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq)
  );

  // Control outputs of the port table
  wire [10:0] control = {
    rx_client_tvalid,
    rx_client_tlast,
    rx_client_tuser,
    tx_client_tready,
    tx_line_valid,
    pready,
    pslverr,
    irq
  };

  // Sampled just before each rising edge. Cycle 0 is the edge at which the block leaves
  // reset, and every cycle from there on must have known control outputs.
  always @(negedge clk) begin
    line_taken = tx_line_valid === 1'b1 && tx_line_ready;
    line_word  = tx_line_data;
    if (checking) begin
      line_words += int'(line_taken);
      client_words += int'(rx_client_tvalid === 1'b1);
    end
    if ($isunknown(control)) last_unknown = cycle;
    if (checking && $isunknown(control)) begin
      errors++;
      if (errors <= 20)
        $display(
            "cycle %0d: unknown control output: tvalid %b tlast %b tuser %b tready %b",
            cycle,
            rx_client_tvalid,
            rx_client_tlast,
            rx_client_tuser,
            tx_client_tready,
            " line valid %b pready %b pslverr %b irq %b",
            tx_line_valid,
            pready,
            pslverr,
            irq
        );
    end
  end

  task automatic step();
    @(posedge clk);
    #0.5;
    cycle++;
  endtask

  // Outputs are read at the falling edge, half a cycle after the inputs change
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output logic error);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = address;
    step();
    penable = 1'b1;
    data = 'x;
    error = 1'bx;
    for (int wait_state = 0; wait_state < 16; wait_state++) begin
      @(negedge clk);
      if (pready !== 1'b0) begin
        data  = prdata;
        error = pslverr;
        break;
      end
      step();
    end
    step();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic error;

    if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 1000;
    cycle = -ResetCycles - SyncEdges;
    last_unknown = cycle - 1;
    errors = 0;
    line_words = 0;
    client_words = 0;
    checking = 1'b0;

    // Reset from an unknown state
    repeat (ResetCycles) step();
    #1.0;
    rst_n = 1'b1;
    repeat (SyncEdges) step();
    checking = 1'b1;

    // First access in the cycle after reset ends
    apb_read(IdAddress, data, error);
    if (data !== IdValue || error !== 1'b0) begin
      errors++;
      $display("ID read gave %h, error %b", data, error);
    end
    apb_read(BuildAddress, data, error);
    if ($isunknown(data) || error !== 1'b0) begin
      errors++;
      $display("BUILD read gave %h, error %b", data, error);
    end
    repeat (IdleCycles) step();

    // Transmit line looped back to the receive line, so that the receiver locks and
    // delivers words from a window memory that started unknown
    repeat (traffic_cycles) begin
      tx_client_tvalid = $urandom_range(3) != 0;
      for (int i = 0; i < WordW / 32; i++) tx_client_tdata[i*32+:32] = $urandom;
      tx_line_ready = $urandom_range(15) != 0;
      rx_line_valid = line_taken;
      rx_line_data  = line_word;
      step();
    end

    $display(
        "gate reset: control outputs last unknown in cycle %0d, checked to cycle %0d, %0d errors",
        last_unknown, cycle, errors);
    $display("gate reset: %0d line words looped back, %0d receive client words", line_words,
             client_words);
    if (traffic_cycles >= ReceiveCycles && client_words == 0) begin
      errors++;
      $display("gate reset: no receive client word in %0d cycles of traffic", traffic_cycles);
    end
    if (errors != 0) $fatal(1, "gate reset: failed");
    $display("gate reset: passed");
    $finish;
  end

endmodule
