// idscp_cc_program: one test program of the control core: code, initial memory image with its
// error ranges, boot address, end address (a jump to itself), interrupt schedule keyed by retire
// PC, traffic settings and cycle limit.
class idscp_cc_program;

  typedef struct {
    logic [31:0] trigger_pc;  // when the core retires this PC ...
    int unsigned delay;       // ... raise the line this many cycles later
    int unsigned line;
    int unsigned hold;        // 0: until taken
  } irq_plan_t;

  string name;
  idscp_ref_pkg::idscp_rv_asm code;
  idscp_ref_pkg::idscp_ref_mem init;
  logic [31:0] boot;
  logic [31:0] end_pc;
  irq_plan_t irq_plan[$];
  idscp_cc_knobs knobs;
  longint unsigned max_cycles = 200000;
  int unsigned fetch_enable_delay = 0;  // cycles from reset release to fetch enable
  logic [31:0] rand_irq_mask = '0;
  int unsigned rand_irq_period = 0;
  // Cycle measurement: the scoreboard notes the cycle of the first retirement of the labels
  // "perf_begin" and "perf_end" (both bound by programs that measure, see the directed test);
  // perf_count instructions of the measured class lie between them.
  // Error ranges seen by the responders only (register-bus store errors: the store is posted and
  // retires in the model too; the design reports the error on bus_err_o), and the number of
  // store error responses the program causes.
  idscp_ref_pkg::idscp_ref_mem dut_errs;  // only its error ranges are used
  int unsigned exp_store_errs = 0;
  string perf_class = "";
  int unsigned perf_count = 0;
  logic [31:0] perf_begin_pc = '1;
  logic [31:0] perf_end_pc = '1;

  function new(string name, idscp_cfg_pkg::cfg_t cfg, logic [31:0] boot);
    this.name = name;
    this.boot = boot;
    code = new(boot);
    init = new(cfg);
    dut_errs = new(cfg);
    knobs = new();
  endfunction

  // Resolves labels and places the code in the initial image. The code must bind "end".
  function void finish();
    code.finish();
    init.load_bytes(code.base, code.bytes);
    end_pc = code.addr_of("end");
    if (perf_class != "") begin
      perf_begin_pc = code.addr_of("perf_begin");
      perf_end_pc   = code.addr_of("perf_end");
    end
  endfunction

  function void add_dut_store_error(logic [31:0] base, logic [31:0] size);
    dut_errs.add_error(base, size, 1'b0, 1'b0, 1'b1);
  endfunction

  function void add_irq(logic [31:0] trigger_pc, int unsigned delay, int unsigned line,
                        int unsigned hold = 0);
    irq_plan_t p;
    p.trigger_pc = trigger_pc;
    p.delay = delay;
    p.line = line;
    p.hold = hold;
    irq_plan.push_back(p);
  endfunction

endclass
