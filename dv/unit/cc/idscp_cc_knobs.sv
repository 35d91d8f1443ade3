// idscp_cc_knobs: traffic settings of the control-core testbench responders: grant probability
// (back-pressure) of each port and the latency range of the memory and register-bus ports, and
// whether the register-bus responders accept requests back to back (as the fabric does: one per
// cycle, answered in order) instead of holding ready low until each response.
class idscp_cc_knobs;
  int unsigned tcm_ready_pct = 100;  // probability (percent) that a TCM port grants in a cycle
  int unsigned fetch_ready_pct = 100;  // the same for the fetch port alone (both must grant)
  int unsigned mem_ready_pct = 100;
  int unsigned mem_lat_min = 1;  // cycles from acceptance to the response
  int unsigned mem_lat_max = 1;
  int unsigned rb_ready_pct = 100;
  int unsigned rb_lat_min = 1;
  int unsigned rb_lat_max = 1;
  bit rb_pipelined = 0;  // accept while earlier requests are unanswered
  int unsigned rb_depth = 8;  // requests outstanding at most when pipelined
  // TCM raw copy: reads of the 8-byte blocks in [raw_flip_lo, raw_flip_hi) get a raw word with
  // bit raw_flip_bit flipped and the syndrome flag set (a corrected single-bit error: the
  // response of the next cycle carries the right data). Empty range: every raw word is right.
  logic [31:0] raw_flip_lo = '0;
  logic [31:0] raw_flip_hi = '0;
  int unsigned raw_flip_bit = 0;

  function void set_random_traffic();
    tcm_ready_pct = 60;
    mem_ready_pct = 50;
    mem_lat_min = 1;
    mem_lat_max = 12;
    rb_ready_pct = 50;
    rb_lat_min = 1;
    rb_lat_max = 6;
  endfunction

  function void set_ideal();
    tcm_ready_pct = 100;
    mem_ready_pct = 100;
    mem_lat_min = 1;
    mem_lat_max = 1;
    rb_ready_pct = 100;
    rb_lat_min = 1;
    rb_lat_max = 1;
  endfunction
endclass
