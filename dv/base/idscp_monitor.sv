// idscp_monitor: base class of a passive monitor. run() samples the interface and puts every
// observed transaction into out_mbx (unbounded), read by a scoreboard.
virtual class idscp_monitor #(
    type T = int
);

  string name;
  mailbox #(T) out_mbx;

  function new(string name);
    this.name = name;
    out_mbx   = new();
  endfunction

  pure virtual task run();

endclass
