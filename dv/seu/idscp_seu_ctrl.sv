// idscp_seu_ctrl: hand-over between a test class and the upset injector module
// (idscp_seu_injector). The test fills the request (target index, bit, word) and raises req in
// the clk_core cycle in which the upset is due; the injector performs it after the next rising
// edge, clears req and raises done. For a protected array the injector then watches the word:
// reads before the first write (overwritten) are counted. The injector counts every EMU event
// by source (err_src_e) from clear() on. restore asks the injector to invert the array bit back
// when the word was not overwritten (no upset is carried into the next run of the simulation).
class idscp_seu_ctrl;

  localparam int unsigned NumSources = 16;

  static bit req = 1'b0;
  static bit done = 1'b0;
  static bit found = 1'b0;
  static bit restore = 1'b0;
  static bit watch = 1'b0;
  static int unsigned target = 0;
  static int unsigned bit_idx = 0;
  static int unsigned word = 0;
  // Array watch
  static int unsigned reads = 0;
  static bit overwritten = 1'b0;
  // EMU events by source since clear()
  static int unsigned emu_events[NumSources];

  static function void clear();
    req = 1'b0;
    done = 1'b0;
    found = 1'b0;
    restore = 1'b0;
    watch = 1'b0;
    reads = 0;
    overwritten = 1'b0;
    foreach (emu_events[s]) emu_events[s] = 0;
  endfunction

  static function void request(int unsigned t, int unsigned b, int unsigned w, bit is_array);
    target = t;
    bit_idx = b;
    word = w;
    watch = is_array;
    done = 1'b0;
    req = 1'b1;
  endfunction

endclass
