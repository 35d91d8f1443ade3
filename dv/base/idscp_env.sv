// idscp_env: base class of a test environment: builds agents and scoreboards in its constructor,
// starts them in run(), forwards resets, and runs the end-of-test checks in final_check().
virtual class idscp_env;

  string name;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task run();

  virtual function void reset();
  endfunction

  virtual function void final_check();
  endfunction

  virtual function void report();
  endfunction

endclass
