// idscp_report: error and warning counting of a simulation and its final verdict.
// Every checker reports through the static functions of this class. final_verdict() prints the
// counts and, as the very last output line, either "TEST PASSED" or "TEST FAILED: <reason>"
// followed by $fatal, so that the exit status and the last line agree.
class idscp_report;

  static int unsigned num_errors = 0;
  static int unsigned num_warnings = 0;
  static int unsigned max_errors = 200;  // stop printing details after this many errors
  static string first_error = "";
  static bit verbose = 0;

  static function void info(string id, string msg);
    $display("[%0t] INFO    %s: %s", $time, id, msg);
  endfunction

  static function void debug(string id, string msg);
    if (verbose) $display("[%0t] DEBUG   %s: %s", $time, id, msg);
  endfunction

  static function void warning(string id, string msg);
    num_warnings++;
    $display("[%0t] WARNING %s: %s", $time, id, msg);
  endfunction

  static function void error(string id, string msg);
    num_errors++;
    if (first_error == "") first_error = {id, ": ", msg};
    if (num_errors <= max_errors) $display("[%0t] ERROR   %s: %s", $time, id, msg);
    else if (num_errors == max_errors + 1)
      $display("[%0t] ERROR   further errors not shown", $time);
  endfunction

  // Convenience check: reports an error when cond is false and returns cond.
  static function bit check(bit cond, string id, string msg);
    if (!cond) error(id, msg);
    return cond;
  endfunction

  static function bit failed();
    return num_errors != 0;
  endfunction

  // Prints the verdict as the last line. Never returns on failure.
  static function void final_verdict();
    $display("REPORT: %0d error(s), %0d warning(s)", num_errors, num_warnings);
    if (num_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d error(s), first: %s", num_errors, first_error);
      $fatal(1);
    end
  endfunction

  // Immediate failure (watchdog, setup error): report and end the simulation.
  static function void fatal(string id, string msg);
    error(id, msg);
    final_verdict();
  endfunction

endclass
