// idscp_top_trace_trig_mem_test: trace start and stop by load and store triggers (trace chapter,
// "Trace start and stop by triggers"; debug chapter, TRIG_CTRL, TRIG_MASK). With TR_CTRL.trig
// set, each compute hart running trace_work_cmp (from the ITCM, firmware trace_boot_4) has two
// triggers with TRIG_MASK = 0xFFFF_FFFF (every data address matches): harts 1 and 2 a store
// trigger with trace action start and a load trigger with trace action stop, harts 3 and 4 the
// reverse. Every retired store (harts 1, 2) or load (harts 3, 4) opens the hart's trace window
// and is traced first; the next retired load (store) is traced last and closes it; the records
// between are traced, the others not. The windows open and close hundreds of times per hart,
// often on adjacent records, so a start or stop applied one record early or late is a coverage
// fault. The control core has no trigger and is never traced. The reconstruction is checked
// complete against that qualification in every window of the test (trace RAM, stop mode). The
// triggers have no action in the cores: the harts run to their end.
class idscp_top_trace_trig_mem_test extends idscp_top_trace_test;

  localparam logic [11:0] HartBlock = 12'h100;
  localparam int unsigned HartBlockBytes = 12'h40;
  localparam logic [11:0] TrigCtrl = 12'h10;
  localparam logic [11:0] TrigAddr = 12'h14;
  localparam logic [11:0] TrigMask = 12'h18;
  localparam int unsigned TrigStride = 12'hC;
  localparam logic [31:0] TrigLoadStart = 32'h12;  // load, trace action 1 (start)
  localparam logic [31:0] TrigStoreStart = 32'h14;  // store, trace action 1 (start)
  localparam logic [31:0] TrigLoadStop = 32'h22;  // load, trace action 2 (stop)
  localparam logic [31:0] TrigStoreStop = 32'h24;  // store, trace action 2 (stop)
  localparam word_t AnyAddr = 32'hFFFF_FFFF;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    add_run("trace_boot_4", "trace_work_cmp", CmpEntryTcm, 32'h1E, 0);
    ctl.trig = 1'b1;
    ctl.expect_harts = 32'h1E;
    run_cycles = 1000000;
  endfunction

  task write_trigger(int unsigned h, int unsigned k, logic [31:0] ctrl, word_t mask);
    logic [11:0] base = 12'(HartBlock + HartBlockBytes * h + TrigStride * k);
    env.apb.write(base + TrigAddr, 32'h0);
    env.apb.write(base + TrigMask, mask);
    env.apb.write(base + TrigCtrl, ctrl);
  endtask

  virtual task before_release();
    for (int unsigned h = 1; h < env.cfg.num_cmp_harts + 1; h++) begin
      bit store_starts = (h <= 2);
      write_trigger(h, 0, store_starts ? TrigStoreStart : TrigLoadStart, AnyAddr);
      write_trigger(h, 1, store_starts ? TrigLoadStop : TrigStoreStop, AnyAddr);
      ctl.trig_set[h] = 1'b1;
      ctl.trig_start[h] = '0;
      ctl.trig_stop[h] = '0;
      ctl.trig_start_mask[h] = AnyAddr;
      ctl.trig_stop_mask[h] = AnyAddr;
      ctl.trig_start_kind[h] = store_starts ? 3'b100 : 3'b010;
      ctl.trig_stop_kind[h] = store_starts ? 3'b010 : 3'b100;
    end
    super.before_release();
  endtask

  virtual task after_run(int unsigned i);
    void'(idscp_report::check(
        ctl.tot_insns[0] == 0,
        name,
        $sformatf(
            "the control core has %0d traced instructions without a trigger", ctl.tot_insns[0])
    ));
    void'(idscp_report::check(
        ctl.tot_segments >= 16,
        name,
        $sformatf(
            "%0d segments in all, fewer than the trigger windows", ctl.tot_segments)
    ));
  endtask

endclass
