// XOR-merges same-cycle updates of one lane that hit the same entry
module dsn_store_merge #(
    parameter int unsigned PORTS = dsn_sched_pkg::UPD_PORTS,
    parameter type upd_t = dsn_sched_pkg::store_upd_t
) (
    input  upd_t [PORTS-1:0] upd_i,
    output upd_t [PORTS-1:0] upd_o
);

  // Later ports fold into the first port with the same target
  logic [PORTS-1:0][PORTS-1:0] same;
  logic [PORTS-1:0][PORTS-1:0] first;
  logic [PORTS-1:0]            folded;

  always_comb begin
    same   = '0;
    first  = '0;
    folded = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        same[port][earlier] = upd_i[port].valid && upd_i[earlier].valid
            && upd_i[port].slot == upd_i[earlier].slot && upd_i[port].entry == upd_i[earlier].entry;
        first[port][earlier] = same[port][earlier] && !folded[port];
        folded[port] = folded[port] || same[port][earlier];
      end
    end
  end

  // First match only, so a value is never added twice
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      upd_o[port] = upd_i[port];
      upd_o[port].valid = upd_i[port].valid && !folded[port];
      for (int unsigned later = port + 1; later < PORTS; later++) begin
        if (first[later][port]) upd_o[port].value = upd_o[port].value ^ upd_i[later].value;
      end
    end
  end

`ifndef SYNTHESIS
  // Outputs are distinct targets
  function automatic logic distinct(upd_t [PORTS-1:0] upd);
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        if (upd[port].valid && upd[earlier].valid && upd[port].slot == upd[earlier].slot
            && upd[port].entry == upd[earlier].entry) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  always_comb begin
    distinct_a : assert (distinct(upd_o));
  end
`endif

endmodule
