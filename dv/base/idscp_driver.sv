// idscp_driver: base class of a driver or responder. run() is forked once by its agent and drives
// the interface for the whole simulation; reset() drops state on a design reset.
virtual class idscp_driver #(
    type T = int
);

  string name;
  mailbox #(T) req_mbx;

  function new(string name);
    this.name = name;
    req_mbx   = new();
  endfunction

  pure virtual task run();

  virtual function void reset();
  endfunction

endclass
