// idscp_top_cov: functional coverage of the top-level tests: retired instruction classes per
// core and per hart (from the reference model's decode), thread interleaving of the compute core
// (hart of a compute retire record against the hart of the previous one), exception causes and
// interrupt causes per hart (records that the design and the model agree on), and AXI manager
// responses by channel, response and burst type. Covergroups for Verilator --coverage-user; the
// same events are counted here so that every test prints what it covered.
class idscp_top_cov;

  covergroup cg_insn with function sample (int core, int cls);
    cp_core: coverpoint core {bins cc = {0}; bins cmp = {1};}
    cp_cls: coverpoint cls {bins cls[] = {[0 : 11]};}
    x_core_cls: cross cp_core, cp_cls;
  endgroup

  covergroup cg_interleave with function sample (int prev_hart, int hart);
    cp_prev: coverpoint prev_hart {bins h[] = {[1 : 7]};}
    cp_hart: coverpoint hart {bins h[] = {[1 : 7]};}
    x_switch: cross cp_prev, cp_hart;
  endgroup

  covergroup cg_hart_insn with function sample (int hart, int cls);
    cp_hart: coverpoint hart {bins h[] = {[0 : 4]};}
    cp_cls: coverpoint cls {bins cls[] = {[0 : 11]};}
    x_hart_cls: cross cp_hart, cp_cls;
  endgroup

  // Exception causes (mcause, interrupt bit clear).
  covergroup cg_exc with function sample (int hart, int cause);
    cp_hart: coverpoint hart {bins h[] = {[0 : 4]};}
    cp_cause: coverpoint cause {
      bins fetch_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall_u = {8};
      bins ecall_m = {11};
    }
    x_hart_cause: cross cp_hart, cp_cause;
  endgroup

  // Interrupt causes (mcause code with the interrupt bit set): software, timer, external, and
  // the local interrupts of the compute harts (16 context hand-over, 17 store bus error).
  covergroup cg_irq with function sample (int hart, int cause);
    cp_hart: coverpoint hart {bins h[] = {[0 : 4]};}
    cp_cause: coverpoint cause {
      bins msi = {3}; bins mti = {7}; bins mei = {11}; bins local16 = {16}; bins local17 = {17};
    }
    x_hart_cause: cross cp_hart, cp_cause;
  endgroup

  covergroup cg_axi with function sample (int write, int resp, int burst);
    cp_write: coverpoint write {bins rd = {0}; bins wr = {1};}
    cp_resp: coverpoint resp {
      bins okay = {0}; bins slverr = {2}; bins decerr = {3}; bins poison = {4};
    }
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    x_resp: cross cp_write, cp_resp;
  endgroup

  int unsigned insn_hits[2][12];
  int unsigned switch_hits[8][8];
  int unsigned hart_insn_hits[8][12];
  int unsigned exc_hits[8][32];
  int unsigned irq_hits[8][32];
  int prev_cmp_hart = 0;

  function new();
    cg_insn = new();
    cg_interleave = new();
    cg_axi = new();
    cg_hart_insn = new();
    cg_exc = new();
    cg_irq = new();
  endfunction

  function void sample_retire(int hart, int cls);
    int core = (hart == 0) ? 0 : 1;
    cg_insn.sample(core, cls);
    insn_hits[core][cls]++;
    cg_hart_insn.sample(hart, cls);
    if (hart >= 0 && hart < 8) hart_insn_hits[hart][cls]++;
    if (hart != 0) begin
      if (prev_cmp_hart != 0) begin
        cg_interleave.sample(prev_cmp_hart, hart);
        switch_hits[prev_cmp_hart][hart]++;
      end
      prev_cmp_hart = hart;
    end
  endfunction

  // A trap record that the design and the model agree on (mcause value).
  function void sample_trap(int hart, logic [31:0] cause);
    int code = int'(cause[4:0]);
    if (cause[31]) begin
      cg_irq.sample(hart, code);
      if (hart >= 0 && hart < 8) irq_hits[hart][code]++;
    end else begin
      cg_exc.sample(hart, code);
      if (hart >= 0 && hart < 8) exc_hits[hart][code]++;
    end
  endfunction

  function void sample_axi(const ref int unsigned counts[2][5][3]);
    for (int w = 0; w < 2; w++)
    for (int r = 0; r < 5; r++)
    for (int b = 0; b < 3; b++) if (counts[w][r][b] != 0) cg_axi.sample(w, r, b);
  endfunction

  function void report();
    string s;
    for (int c = 0; c < 2; c++) begin
      s = "";
      for (int k = 0; k < 12; k++) begin
        s = {
          s,
          $sformatf(
              " %s=%0d",
              idscp_ref_hart::class_name(
                  idscp_ref_hart::insn_class_e'(k)
              ),
              insn_hits[c][k]
          )
        };
      end
      idscp_report::info("coverage", {c == 0 ? "control core:" : "compute core:", s});
    end
    s = "";
    for (int p = 1; p < 8; p++)
    for (int h = 1; h < 8; h++)
    if (switch_hits[p][h] != 0) s = {s, $sformatf(" %0d->%0d=%0d", p, h, switch_hits[p][h])};
    idscp_report::info("coverage", {"compute hart sequence:", s});
    for (int h = 0; h < 8; h++) begin
      string e = "";
      string q = "";
      for (int c = 0; c < 32; c++) begin
        if (exc_hits[h][c] != 0) e = {e, $sformatf(" %0d=%0d", c, exc_hits[h][c])};
        if (irq_hits[h][c] != 0) q = {q, $sformatf(" %0d=%0d", c, irq_hits[h][c])};
      end
      if (e != "" || q != "")
        idscp_report::info("coverage", $sformatf(
                           "hart %0d exception causes:%s; interrupt causes:%s", h, e, q));
    end
  endfunction

endclass
