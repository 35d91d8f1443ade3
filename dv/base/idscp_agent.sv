// idscp_agent: base class of an agent, the container of the driver and monitor of one interface.
// run() starts its components; reset() forwards a design reset; report() prints statistics.
virtual class idscp_agent;

  string name;
  bit active = 1'b1;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task run();

  virtual function void reset();
  endfunction

  virtual function void report();
  endfunction

endclass
