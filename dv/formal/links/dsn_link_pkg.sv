// Roles of a border checker in the proofs and simulations of the receive decode path
package dsn_link_pkg;

  // Where a border checker sits. In the proof of the link that drives the border, its
  // forward properties are assertions and its backward ones assumptions, and in the proof of
  // the receiving link the other way round. A simulation asserts both.
  localparam int unsigned LINK_SIM = 0;
  localparam int unsigned LINK_DRIVER = 1;
  localparam int unsigned LINK_RECEIVER = 2;
  // Both neighbours take the border from a third unit (the aligner), so both assume it
  localparam int unsigned LINK_SHARED = 3;

  function automatic bit forward_checked(int unsigned role);
    return role == LINK_SIM || role == LINK_DRIVER;
  endfunction

  function automatic bit backward_checked(int unsigned role);
    return role == LINK_SIM || role == LINK_RECEIVER;
  endfunction

endpackage
