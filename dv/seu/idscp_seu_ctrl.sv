// idscp_seu_ctrl: hand-over between the test class and the modules of the SEU bench: the upset
// injector (idscp_seu_injector) and the back-door TCM loader (idscp_seu_backdoor).
// Upset: the test fills the request (target index, bit, word) and raises req in the clk_core
// cycle in which the upset is due; the injector performs it after the next rising edge, records
// the cycle (upset_cycle, the injector's cycle count), clears req and raises done. For a protected
// array the injector then follows the upset bit: the first check that examined it (checked,
// check_cycle: the cycle of the array read the check examined; checks counts them) and the first
// write that replaced its protection group (overwritten, write_cycle). query asks for the valid
// bit of the bit's cache line (line_valid). Until the write, it also follows that valid bit:
// seen_invalid once the line was invalid after the upset, fill_unwritten when the line became
// valid after that without the bit written (a fill makes a line valid only after it has written
// the whole line: doc/seu.rst, "Classification of an array upset"). The injector counts every
// EMU event by source (err_src_e) from clear() on, and the rising edges of the interrupt lines of
// every hart and of the watchdog's reset request (irq_edges, by line: see the injector). restore
// asks it to invert the array bit back when the word was not overwritten (no upset is carried
// into the next run of a simulation). The injector turns the DUT's assertions off with the upset
// (an upset may break an invariant that an assertion states; the run is classified by its
// results); asserts_on asks it to turn them on again.
// State hash: hash_req asks the injector for the hash of the complex's state at the next falling
// edge (hash_val: seu_state_hash of the generated cases and the injector's interrupt-line
// samples; hash_on: the cases hold the whole state, not a stub) and whether an array upset is
// settled then (settled: none is followed, or its word was written more than the check latency
// ago, so no later check can count; and the upset's force has ended).
// Back door: bd_word[r] holds every codeword of TCM RAM r (0, 1: ITCM lanes 0 and 1 by row;
// 2, 3: DTCM banks 0 and 1 by word). bd_req with bd_compare = 0 writes them into the RAMs and ends
// the init engine; with bd_compare = 1 it compares the RAMs with them (bd_mismatches, bd_first).
class idscp_seu_ctrl;

  localparam int unsigned NumSources = 32;
  // Interrupt lines counted: hart_irq_t of the control core and of each compute hart (19 bits
  // each) and the watchdog's reset request, at most MaxIrqLines.
  localparam int unsigned IrqLineBits = 19;
  localparam int unsigned MaxIrqLines = 128;
  localparam int unsigned NumTcmRams = 4;
  localparam int unsigned CodeW = 39;

  static bit req = 1'b0;
  static bit done = 1'b0;
  static bit found = 1'b0;
  static bit restore = 1'b0;
  static bit watch = 1'b0;
  static bit asserts_on = 1'b0;
  static int unsigned target = 0;
  static int unsigned bit_idx = 0;
  static int unsigned word = 0;
  static longint unsigned upset_cycle = 0;
  // Array upset: first check, first overwrite, line valid at the query
  static bit checked = 1'b0;
  static longint unsigned check_cycle = 0;
  static int unsigned checks = 0;
  static bit overwritten = 1'b0;
  static longint unsigned write_cycle = 0;
  static bit query = 1'b0;
  static bit line_valid = 1'b0;
  static bit seen_invalid = 1'b0;
  static bit fill_unwritten = 1'b0;
  // State hash
  static bit hash_req = 1'b0;
  static bit hash_on = 1'b0;
  static longint unsigned hash_val = 0;
  static bit settled = 1'b0;
  // EMU events by source since clear()
  static int unsigned emu_events[NumSources];
  // Rising edges of the interrupt lines since clear(); irq_lines: lines counted
  static int unsigned irq_edges[MaxIrqLines];
  static int unsigned irq_lines = 0;
  // Back-door TCM load
  static bit bd_req = 1'b0;
  static bit bd_compare = 1'b0;
  static bit bd_done = 1'b0;
  static logic [CodeW-1:0] bd_word[NumTcmRams][$];
  static int unsigned bd_mismatches = 0;
  static string bd_first = "";

  static function void clear();
    req = 1'b0;
    done = 1'b0;
    found = 1'b0;
    restore = 1'b0;
    watch = 1'b0;
    checked = 1'b0;
    check_cycle = 0;
    checks = 0;
    overwritten = 1'b0;
    write_cycle = 0;
    query = 1'b0;
    line_valid = 1'b0;
    seen_invalid = 1'b0;
    fill_unwritten = 1'b0;
    foreach (emu_events[s]) emu_events[s] = 0;
    foreach (irq_edges[i]) irq_edges[i] = 0;
  endfunction

  static function void request(int unsigned t, int unsigned b, int unsigned w, bit is_array);
    target = t;
    bit_idx = b;
    word = w;
    watch = is_array;
    done = 1'b0;
    req = 1'b1;
  endfunction

  // One step of the state hash: a bijective 64-bit mix (the finalizer of splitmix64) of the hash
  // so far with the next 64 bits of state.
  static function longint unsigned mix(longint unsigned h, longint unsigned v);
    longint unsigned x = h ^ v;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  // (39,32) SECDED codeword of the TCMs (idscp_secded_pkg: data bits 0..31, check bit r the
  // parity of the data bits of row r).
  static function logic [CodeW-1:0] tcm_code(logic [31:0] data);
    logic [6:0] check;
    for (int unsigned r = 0; r < 7; r++) check[r] = ^(data & idscp_secded_pkg::HRow[r]);
    return {check, data};
  endfunction

endclass
