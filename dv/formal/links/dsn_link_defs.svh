// Border property macro of the link proofs
`ifndef DSN_LINK_DEFS_SVH
`define DSN_LINK_DEFS_SVH

// One border property. CHECKED is a constant: 1 asserts COND, 0 assumes it. The proof form
// is an immediate assertion, because the front end of the proofs takes no other, and a
// simulation asserts the concurrent form whatever CHECKED says. The module must have clk
// and rst_n.
`ifdef FORMAL
`define DSN_BORDER_PROP(NAME, CHECKED, COND) \
  if (CHECKED) begin : g_``NAME``_check \
    always_comb begin \
      if (rst_n) begin \
        NAME``_p : assert (COND); \
      end \
    end \
  end else begin : g_``NAME``_rely \
    always_comb begin \
      if (rst_n) begin \
        NAME``_p : assume (COND); \
      end \
    end \
  end
`else
`define DSN_BORDER_PROP(NAME, CHECKED, COND) \
  NAME``_a : assert property (@(posedge clk) disable iff (!rst_n) (COND));
`endif

`endif
