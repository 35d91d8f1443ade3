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
  logic [31:0] rand_irq_mask = '0;
  int unsigned rand_irq_period = 0;

  function new(string name, idscp_cfg_pkg::cfg_t cfg, logic [31:0] boot);
    this.name = name;
    this.boot = boot;
    code = new(boot);
    init = new(cfg);
    knobs = new();
  endfunction

  // Resolves labels and places the code in the initial image. The code must bind "end".
  function void finish();
    code.finish();
    init.load_bytes(code.base, code.bytes);
    end_pc = code.addr_of("end");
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
