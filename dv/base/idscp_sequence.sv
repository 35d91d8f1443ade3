// idscp_sequence: base class of a stimulus sequence. body() produces transactions and puts them
// into the driver's mailbox given to start(); a sequence finishes when body() returns.
virtual class idscp_sequence #(
    type T = int
);

  string name;
  mailbox #(T) out_mbx;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task body();

  task start(mailbox#(T) mbx);
    out_mbx = mbx;
    body();
  endtask

  // Sends one item to the driver; blocks while the mailbox is full.
  task send(T item);
    out_mbx.put(item);
  endtask

endclass
