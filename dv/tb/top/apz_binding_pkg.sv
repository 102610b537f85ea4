package apz_binding_pkg;

  // cycle in which each sequence number was bound to a slot, in the testbench cycle count
  longint unsigned bound_cycle[int];

endpackage
