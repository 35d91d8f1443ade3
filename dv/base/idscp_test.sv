// idscp_test: base class of a test. The top module constructs one test, calls run() and then
// finish(), which prints the environment's report and the verdict (last output line).
virtual class idscp_test;

  string name;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task run();

  virtual function void report();
  endfunction

  function void finish();
    report();
    idscp_report::final_verdict();
  endfunction

endclass
