// idscp_transaction: base class of every transaction passed between testbench components.
// Carries a sequence number and the simulation time of its creation or observation.
virtual class idscp_transaction;

  static int unsigned next_id = 0;
  int unsigned id;
  time stamp;

  function new();
    id = next_id++;
    stamp = $time;
  endfunction

  pure virtual function string convert2string();

endclass
