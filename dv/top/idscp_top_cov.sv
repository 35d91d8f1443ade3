// idscp_top_cov: functional coverage of the top-level tests: retired instruction classes per
// core (from the reference model's decode), thread interleaving of the compute core (hart of a
// compute retire record against the hart of the previous one), and AXI manager responses by
// channel, response and burst type. Covergroups for Verilator --coverage-user; the same events
// are counted here so that every test prints what it covered.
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
  int prev_cmp_hart = 0;

  function new();
    cg_insn = new();
    cg_interleave = new();
    cg_axi = new();
  endfunction

  function void sample_retire(int hart, int cls);
    int core = (hart == 0) ? 0 : 1;
    cg_insn.sample(core, cls);
    insn_hits[core][cls]++;
    if (hart != 0) begin
      if (prev_cmp_hart != 0) begin
        cg_interleave.sample(prev_cmp_hart, hart);
        switch_hits[prev_cmp_hart][hart]++;
      end
      prev_cmp_hart = hart;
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
  endfunction

endclass
