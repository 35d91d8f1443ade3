// idscp_cc_cycle_check: cycle figures of the control core's performance table, measured from the
// retire interface and checked against the chapter (doc/units/ctrl_core.rst, Performance; run by
// cc_directed). Each program retires Count instances of its class between the labels perf_begin
// and perf_end, code in the ITCM, ideal responders; the figure is (retire cycle of perf_end -
// retire cycle of perf_begin - 1) / Count, the cycles between retirements of one instance in a
// steady stream (the 1 is the closing single-cycle ALU instruction). The programs are those of
// idscp_cc_dir_progs::perf() and a chain of taken backward branches (each branch the first
// instruction at the target of the one before). The replay figures run the same programs with a
// single-bit error in the raw TCM word of every block read in their data (load) or code (fetch)
// range: the TCM responder flips one raw bit and sets the syndrome flag, the response carries
// the right word. Each figure is printed on one line,
// "cc_directed: <name> <cycles> (chapter <value>, aim <aim>)", and must equal the chapter's value
// of the present design; the aims are the targets of the pipeline redesign, printed next to the
// figure and not checked.
class idscp_cc_cycle_check;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;

  typedef struct {
    string name;     // printed name
    string cls;      // idscp_cc_dir_progs::perf() class, or "branch_taken_bwd"
    real   chapter;  // cycles per instance in the chapter's table (present design)
    real   aim;      // aim of the redesign (0: none)
    int    flip;     // single-bit raw-word errors: 0 none, 1 in the data, 2 in the code
  } figure_t;

  localparam int FlipNone = 0;
  localparam int FlipData = 1;
  localparam int FlipCode = 2;
  localparam word_t PerfData = idscp_cc_dir_progs::Dtcm + 32'h40;  // perf programs' load data

  localparam int unsigned Count = 16;
  localparam real Tolerance = 0.005;

  idscp_cc_env env;
  idscp_cfg_pkg::cfg_t cfg;
  int unsigned passed = 0;
  int unsigned failed = 0;

  // Chapter values (Performance table, second pipeline design): TCM load + dependent add 3.00,
  // independent TCM loads 1.00, taken forward branch 4.00, a taken backward branch (predicted by
  // fetch's predecode like a JAL) 3.00, JAL 3.00, JALR 4.00, MUL 10.00, DIV 34.00; with a
  // single-bit raw-word error in every load 4.00 (one replay cycle), in every fetch block of a
  // JAL chain 5.00 (the target block waits for its corrected word). The replay aims are the
  // error-free figure plus 3.
  figure_t figures[$] = '{
      '{"load_use_pair", "load_tcm_use", 3.0, 3.0, FlipNone},
      '{"load_independent", "load_tcm", 1.0, 1.0, FlipNone},
      '{"branch_taken_fwd", "branch_taken_fwd", 4.0, 4.0, FlipNone},
      '{"branch_taken_bwd", "branch_taken_bwd", 3.0, 4.0, FlipNone},
      '{"jal", "jal", 3.0, 3.0, FlipNone},
      '{"jalr", "jalr", 4.0, 4.0, FlipNone},
      '{"mul", "mul", 10.0, 10.0, FlipNone},
      '{"div", "div", 34.0, 35.0, FlipNone},
      '{"load_use_pair_replay", "load_tcm_use", 4.0, 6.0, FlipData},
      '{"jal_replay", "jal", 5.0, 6.0, FlipCode}
  };

  function new(idscp_cc_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  // perf_begin, then Count taken backward branches (each to the one laid out before it), then
  // perf_end.
  function idscp_cc_program bwd_chain(idscp_cc_dir_progs dp);
    idscp_cc_program g = dp.begin_prog("cycles_branch_taken_bwd");
    A p = g.code;
    g.perf_class = "branch_taken_bwd";
    g.perf_count = Count;
    p.j_to(0, "perf_begin");
    p.label("perf_end");
    p.emit(A::addi(9, 0, 1));
    p.j_to(0, "end");
    for (int unsigned i = 1; i <= Count; i++) begin
      if (i == Count) begin
        p.label("perf_begin");
        p.emit(A::addi(9, 0, 0));
      end
      p.label($sformatf("b%0d", i));
      p.br(idscp_riscv_pkg::F3_BEQ, 0, 0, (i == 1) ? "perf_end" : $sformatf("b%0d", i - 1));
    end
    dp.end_prog(g);
    return g;
  endfunction

  task run(string only);
    idscp_cc_dir_progs dp = new(cfg);
    foreach (figures[i]) begin
      idscp_cc_program g;
      bit ok;
      real cyc;
      string aim;
      if (figures[i].cls == "branch_taken_bwd") begin
        g = bwd_chain(dp);
      end else begin
        g = dp.perf(figures[i].cls);
        g.name = {"cycles_", figures[i].name};
      end
      if (figures[i].flip == FlipData) begin
        g.knobs.raw_flip_lo  = PerfData;
        g.knobs.raw_flip_hi  = PerfData + 32'h100;
        g.knobs.raw_flip_bit = 5;
      end else if (figures[i].flip == FlipCode) begin
        g.knobs.raw_flip_lo  = idscp_cc_dir_progs::ItcmCode;
        g.knobs.raw_flip_hi  = idscp_cc_dir_progs::ItcmCode + 32'h4000;
        g.knobs.raw_flip_bit = 3;
      end
      if (only != "" && g.name != only) continue;
      env.run_program(g, 0, ok);
      if (env.sb.perf_begin_cycle == 0 || env.sb.perf_end_cycle <= env.sb.perf_begin_cycle) begin
        idscp_dv_pkg::idscp_report::error(
            "cc_directed", {
            "check cycle_table: ", figures[i].name, ": measurement labels not retired"});
        failed++;
        continue;
      end
      cyc = real'(env.sb.perf_end_cycle - env.sb.perf_begin_cycle - 1) / g.perf_count;
      aim = (figures[i].aim == 0.0) ? "-" : $sformatf("<= %0.0f", figures[i].aim);
      $display("cc_directed: %s %0.2f (chapter %0.2f, aim %s)", figures[i].name, cyc,
               figures[i].chapter, aim);
      if (cyc > figures[i].chapter + Tolerance || cyc < figures[i].chapter - Tolerance) begin
        idscp_dv_pkg::idscp_report::error("cc_directed", $sformatf(
                                          "check cycle_table: %s %0.2f cycles, chapter %0.2f",
                                          figures[i].name,
                                          cyc,
                                          figures[i].chapter
                                          ));
        ok = 0;
      end
      if (ok) passed++;
      else failed++;
    end
  endtask

endclass
