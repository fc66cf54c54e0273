// Window scheduler to window memory: the handshake and the shape of a group of data flips
module dsn_border_sched_window
  import dsn_fec_pkg::*;
  import dsn_link_pkg::*;
#(
    parameter dsn_cfg_t CFG = DSN_CFG,
    parameter type flip_t = dsn_fec_pkg::flip_t,
    parameter int unsigned ROLE = LINK_SIM,
    localparam int unsigned GROUP_FLIPS = CFG.lanes * CFG.t
) (
    input logic                    clk,
    // The concurrent forms sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input flip_t [GROUP_FLIPS-1:0] flip,
    input logic                    flip_valid,
    input logic                    flip_ready
);

  `include "dsn_link_defs.svh"

  localparam bit FORWARD = forward_checked(ROLE);
  localparam int unsigned WORDS = win_words(CFG);
  localparam int unsigned WORD_BITS = CFG.word_width;

  // An offered group that was not taken
  logic                    waiting;
  flip_t [GROUP_FLIPS-1:0] waiting_flip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= flip_valid && !flip_ready;
    end
  end

  always_ff @(posedge clk) begin
    waiting_flip <= flip;
  end

  // Every flip names a bit of the window, and no two flips of a group name the same bit,
  // because each bit of a set belongs to one component only
  logic shape_ok;

  always_comb begin
    shape_ok = 1'b1;
    for (int unsigned index = 0; index < GROUP_FLIPS; index++) begin
      if (flip[index].valid) begin
        if (32'(flip[index].addr) >= WORDS || 32'(flip[index].bit_index) >= WORD_BITS) begin
          shape_ok = 1'b0;
        end
        for (int unsigned other = 0; other < index; other++) begin
          if (flip[other].valid && flip[other].addr == flip[index].addr
              && flip[other].bit_index == flip[index].bit_index) begin
            shape_ok = 1'b0;
          end
        end
      end
    end
  end

  `DSN_BORDER_PROP(flip_hold, FORWARD, !waiting || (flip_valid && flip == waiting_flip))
  `DSN_BORDER_PROP(flip_shape, FORWARD, !flip_valid || shape_ok)

endmodule
