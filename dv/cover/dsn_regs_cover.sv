// Cover points of the register block: every interrupt cause
module dsn_regs_cover (
    input logic                                clk,
    input logic                                rst_n,
    input logic [dsn_regs_pkg::IRQ_CAUSES-1:0] cause,
    input logic [dsn_regs_pkg::IRQ_CAUSES-1:0] irq_clear
);

  import dsn_regs_pkg::*;

  c_irq_oof :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_OOF]);

  c_irq_lof :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_LOF]);

  c_irq_mf_lost :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_MF_LOST]);

  c_irq_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_UNCORR]);

  c_irq_signal_degrade :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_SD]);

  c_irq_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_OVERRUN]);

  c_irq_early_departure :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_EARLY]);

  c_irq_tx_fill :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_TX_FILL]);

  c_irq_rx_mode :
  cover property (@(posedge clk) disable iff (!rst_n) cause[IRQ_RX_MODE]);

  // A clear in the cycle its cause sets the bit again
  c_irq_clear_meets_cause :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_clear & cause) != '0);

endmodule

bind dsn_regs dsn_regs_cover u_cover (.*);
