// idscp_top_cc_fence_test: FENCE right behind a TCM store of the control core, followed by TCM
// loads (control-core chapter, Data accesses and ordering: FENCE completes only when no posted
// store is buffered or in flight; a later load of the same word reads the stored value). The
// firmware cc_fence (cc_fence_2 in bring-up: its bank-1 area inside the 4 KB DTCM) runs alone
// from the ITCM: 40 probes, each a word or halfword store to the DTCM, nothing, a nop or a c.nop,
// a FENCE and two loads (word, halfword and byte kinds) of the stored word and of the next word,
// in either bank and across the banks (dv/tests/cases/cc_fence.S); the firmware checks every
// loaded value against the value the assembler computed (verdict). Every retire record of the
// control core is compared with the reference model (so every load value too), both loads of
// every probe must complete (the run's cycle budget ends a hung core as a failure), the design's
// assertions are on, and the two DTCM areas are read back through the AXI subordinate and
// compared with the model memory. Run 0 has the TCMs to itself; in run 1 the AXI subordinate
// reads the same areas in a loop while the firmware runs, so the control core's accesses meet
// the subordinate's in the DTCM arbiters.
class idscp_top_cc_fence_test extends idscp_top_rand_test;

  localparam word_t Bank0Area = 32'h0010_0100;
  localparam int unsigned AreaBytes = 512;

  word_t bank1_area;
  bit traffic_on;
  int unsigned traffic_reads;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    bit main_cfg = env.cfg.dtcm_bytes > 32'h1000;
    string fw = main_cfg ? "cc_fence" : "cc_fence_2";
    // The area of the firmware's BANK1_AREA build parameter (dv/tests/cases/programs.mk).
    bank1_area = main_cfg ? 32'h0011_0100 : 32'h0010_0C00;
    // The bank bit is DTCM offset bit log2(dtcm_bytes) - 1 (TCM chapter).
    if ((bank1_area - idscp_pkg::DtcmBase) < env.cfg.dtcm_bytes / 2 ||
        (bank1_area + AreaBytes - idscp_pkg::DtcmBase) > env.cfg.dtcm_bytes ||
        (Bank0Area + AreaBytes - idscp_pkg::DtcmBase) > env.cfg.dtcm_bytes / 2)
      idscp_report::fatal(name, "probe areas not in DTCM banks 0 and 1 of this configuration");
    for (int unsigned i = 0; i < 2; i++) begin
      add_run(fw, "", BootAddr, 32'h0, 0);
      add_check(i, Bank0Area, AreaBytes);
      add_check(i, bank1_area, AreaBytes);
    end
    run_cycles = 100000;
  endfunction

  // Run 1: AXI subordinate reads of both areas (single beats and 8-beat bursts) until the
  // control core's verdict.
  task traffic();
    int unsigned k = 0;
    while (traffic_on && !env.sb.cc_status_seen) begin
      logic [31:0] d[$];
      idscp_axi_pkg::axi_resp_e r[$];
      word_t base = (k % 2 == 0) ? Bank0Area : bank1_area;
      word_t a = base + 4 * ((k * 13) % (AreaBytes / 4 - 8));
      env.host.read_burst(a, (k % 3 == 0) ? 8 : 1, idscp_axi_pkg::AXI_BURST_INCR, 3'd2, d, r);
      foreach (r[i]) begin
        if (r[i] != idscp_axi_pkg::AXI_RESP_OKAY)
          idscp_report::error(name, $sformatf("subordinate read at 0x%08h answered %0d", a, r[i]));
      end
      traffic_reads++;
      k++;
    end
  endtask

  virtual task run_started(int unsigned i);
    if (i != 1) return;
    traffic_on = 1'b1;
    traffic_reads = 0;
    fork
      traffic();
    join_none
  endtask

  virtual task run_finished(int unsigned i);
    if (i != 1) return;
    traffic_on = 1'b0;
    // The last read of the loop ends before the areas are read back.
    env.wait_cycles(200);
    idscp_report::info(name, $sformatf(
                       "run 1: %0d subordinate reads beside the firmware", traffic_reads));
    void'(idscp_report::check(traffic_reads > 0, name, "run 1: no subordinate read"));
  endtask

  virtual task body();
    super.body();
    void'(idscp_report::check(
        env.sb.retired[0] > 0 && !env.sb.diverged[0],
        name,
        $sformatf(
            "control core: %0d records, differs from the model %0d",
            env.sb.retired[0],
            env.sb.diverged[0])
    ));
  endtask

endclass
