// idscp_mut_cc_pkg: directed checks of the control core that the other control-core tests leave
// open, run on the control-core unit environment (dv/unit/cc).
// * c.addi4spn with every immediate bit alone and all of them together: the scoreboard compares
//   each register write with the reference model.
// * Early TCM loads: a stream of 16 independent byte loads at odd DTCM addresses, and of
//   halfword loads at addresses 2 modulo 4, are aligned loads; the unit chapter requests every
//   aligned TCM load from decode, so such a stream costs the cycles of a stream of word loads
//   (1.5 cycles per load with ideal responders).
package idscp_mut_cc_pkg;

  import idscp_cc_tb_pkg::*;

  class idscp_mut_cc_test extends idscp_dv_pkg::idscp_test;

    typedef idscp_ref_pkg::idscp_rv_asm A;
    typedef logic [31:0] word_t;

    localparam word_t Dtcm = 32'h0010_0000;
    localparam int unsigned LoadCount = 16;
    // Cycles per load of a stream of independent TCM loads (unit chapter, ideal responders).
    localparam real LoadStreamCpi = 1.5;

    idscp_cc_env env;
    int unsigned passed = 0;
    int unsigned failed = 0;

    function new(idscp_cc_env env);
      super.new("mut_cc");
      this.env = env;
    endfunction

    // c.addi4spn rd', sp, nzuimm for each bit of nzuimm[9:2] alone, then all of them.
    function idscp_cc_program addi4spn(idscp_cc_dir_progs dp);
      idscp_cc_program g = dp.begin_prog("addi4spn");
      A p = g.code;
      p.li(2, Dtcm + 32'h200);
      for (int unsigned b = 2; b <= 9; b++) begin
        p.emit(A::c_addi4spn(5'(8 + b - 2), 1 << b));
      end
      p.emit(A::c_addi4spn(8, 32'h3FC));
      dp.end_prog(g);
      return g;
    endfunction

    // LoadCount loads of one kind between perf_begin and perf_end, base x10 in the DTCM.
    function idscp_cc_program load_stream(idscp_cc_dir_progs dp, string kind);
      idscp_cc_program g = dp.begin_prog({"load_stream_", kind});
      A p = g.code;
      g.perf_class = kind;
      g.perf_count = LoadCount;
      p.li(10, Dtcm + 32'h40);
      p.label("perf_begin");
      p.emit(A::addi(9, 0, 0));
      for (int unsigned i = 0; i < LoadCount; i++) begin
        case (kind)
          "lb_odd": p.emit(A::lb(6, 10, 2 * i + 1));
          "lbu_odd": p.emit(A::lbu(6, 10, 2 * i + 1));
          "lh_2mod4": p.emit(A::lh(6, 10, 4 * i + 2));
          default: p.emit(A::lw(6, 10, 4 * i));
        endcase
      end
      p.label("perf_end");
      p.emit(A::addi(9, 0, 1));
      dp.end_prog(g);
      return g;
    endfunction

    task run_one(idscp_cc_program g);
      bit ok;
      env.run_program(g, 0, ok);
      if (ok) passed++;
      else failed++;
    endtask

    virtual task run();
      idscp_cc_dir_progs dp = new(env.cfg);
      string kinds[4] = '{"lw", "lb_odd", "lbu_odd", "lh_2mod4"};
      run_one(addi4spn(dp));
      foreach (kinds[k]) begin
        idscp_cc_program g = load_stream(dp, kinds[k]);
        longint unsigned cycles;
        real cpi;
        run_one(g);
        if (env.sb.perf_begin_cycle == 0 || env.sb.perf_end_cycle <= env.sb.perf_begin_cycle) begin
          idscp_dv_pkg::idscp_report::error(name, {g.name, ": measurement labels not retired"});
          continue;
        end
        // The 1 is the closing single-cycle instruction at perf_end.
        cycles = env.sb.perf_end_cycle - env.sb.perf_begin_cycle - 1;
        cpi = real'(cycles) / LoadCount;
        idscp_dv_pkg::idscp_report::info(
            name, $sformatf(
            "%s: %0d loads in %0d cycles, %0.2f cycles/load", kinds[k], LoadCount, cycles, cpi));
        if (cpi > LoadStreamCpi) begin
          idscp_dv_pkg::idscp_report::error(
              name, $sformatf(
              "%s: %0.2f cycles/load, expected at most %0.2f", kinds[k], cpi, LoadStreamCpi));
        end
      end
    endtask

    virtual function void report();
      idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                       "%0d programs passed, %0d failed", passed, failed));
    endfunction

  endclass

endpackage
