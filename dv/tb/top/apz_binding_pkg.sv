package apz_binding_pkg;

  // cycle in which each sequence number was bound to a slot, counted from the first clock edge
  longint unsigned bound_cycle[int];

endpackage
