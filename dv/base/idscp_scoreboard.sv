// idscp_scoreboard: base class of a scoreboard. Counts comparisons and mismatches; mismatches are
// reported through idscp_report. Subclasses implement run() (consuming monitor mailboxes) and
// final_check() (end-of-test checks such as empty queues and final memory images).
virtual class idscp_scoreboard;

  string name;
  int unsigned num_checks = 0;
  int unsigned num_mismatches = 0;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task run();

  virtual function void final_check();
  endfunction

  // Compares two values; reports a mismatch with the given context.
  function bit compare(logic [63:0] actual, logic [63:0] expected, string what, string ctx);
    num_checks++;
    if (actual !== expected) begin
      num_mismatches++;
      idscp_report::error(
          name, $sformatf(
          "%s mismatch: actual 0x%0h expected 0x%0h (%s)", what, actual, expected, ctx));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  virtual function void report();
    idscp_report::info(name, $sformatf("%0d checks, %0d mismatches", num_checks, num_mismatches));
  endfunction

endclass
