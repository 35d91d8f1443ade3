// idscp_top_trace_trig_mem_test: trace start and stop by load and store triggers (trace chapter,
// "Trace start and stop by triggers"; debug chapter, TRIG_CTRL, TRIG_MASK). With TR_CTRL.trig
// set, each compute hart running trace_work_cmp (from the ITCM, firmware trace_boot_4) has a
// start and a stop trigger, each with its compare address and mask:
// * hart 1: start on any store, stop on any load (TRIG_MASK = 0xFFFF_FFFF): a window from each
//   store after a load to the next load, among them the stack stores of every call of step()
//   (closed by its first load) and windows of adjacent records at the end of main();
// * hart 2: start on a store into the mailbox page (TRIG_ADDR = MboxBase, TRIG_MASK =
//   MboxBytes - 1; the program's stack and data lie below it), stop on any load: windows only
//   at the mailbox stores at the end (AUX, RESULT, DONE; EXIT in crt0, open to the end);
// * hart 3: start on any load, stop on any store;
// * hart 4: start on any load, stop on the store to its own DONE word (TRIG_MASK = 0): one
//   window from the first load through every stack and AUX or RESULT store to that store, then
//   one from the next load to the end.
// The expected qualification follows the chapter's rule on the retire records (data address
// and kind, compared by the scoreboard with Spike), so a start or stop applied one record early
// or late, a mask not applied or applied to the pc instead of the data address is a coverage
// fault. The control core has no trigger and is never traced. The reconstruction is checked
// complete against that qualification in every window of the test (trace RAM, stop mode); every
// compute hart must have trigger windows opened and closed inside the traced intervals. The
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

  task write_trigger(int unsigned h, int unsigned k, logic [31:0] ctrl, word_t addr, word_t mask);
    logic [11:0] base = 12'(HartBlock + HartBlockBytes * h + TrigStride * k);
    env.apb.write(base + TrigAddr, addr);
    env.apb.write(base + TrigMask, mask);
    env.apb.write(base + TrigCtrl, ctrl);
  endtask

  // Hart h's start trigger (trigger 0) and stop trigger (trigger 1), written to the debug module
  // and given to the trace controller for the expected qualification.
  task set_triggers(int unsigned h, bit start_store, word_t start_addr, word_t start_mask,
                    bit stop_store, word_t stop_addr, word_t stop_mask);
    write_trigger(h, 0, start_store ? TrigStoreStart : TrigLoadStart, start_addr, start_mask);
    write_trigger(h, 1, stop_store ? TrigStoreStop : TrigLoadStop, stop_addr, stop_mask);
    ctl.trig_set[h] = 1'b1;
    ctl.trig_start[h] = start_addr;
    ctl.trig_stop[h] = stop_addr;
    ctl.trig_start_mask[h] = start_mask;
    ctl.trig_stop_mask[h] = stop_mask;
    ctl.trig_start_kind[h] = start_store ? 3'b100 : 3'b010;
    ctl.trig_stop_kind[h] = stop_store ? 3'b100 : 3'b010;
  endtask

  virtual task before_release();
    set_triggers(1, 1'b1, '0, AnyAddr, 1'b0, '0, AnyAddr);
    set_triggers(2, 1'b1, MboxBase, MboxBytes - 1, 1'b0, '0, AnyAddr);
    set_triggers(3, 1'b0, '0, AnyAddr, 1'b1, '0, AnyAddr);
    set_triggers(4, 1'b0, '0, AnyAddr, 1'b1, MboxDone + 4 * 4, '0);
    super.before_release();
  endtask

  virtual task after_run(int unsigned i);
    void'(idscp_report::check(
        ctl.tot_insns[0] == 0,
        name,
        $sformatf(
            "the control core has %0d traced instructions without a trigger", ctl.tot_insns[0])
    ));
    for (int unsigned h = 1; h <= 4; h++) begin
      idscp_report::info(name, $sformatf(
                         "hart %0d: %0d trigger windows opened, %0d closed in the traced intervals",
                         h,
                         ctl.tot_trig_opens[h],
                         ctl.tot_trig_closes[h]
                         ));
      void'(idscp_report::check(
          ctl.tot_trig_opens[h] >= 2 && ctl.tot_trig_closes[h] >= 1,
          name,
          $sformatf(
              "hart %0d: %0d trigger windows opened, %0d closed; expected at least 2 and 1",
              h,
              ctl.tot_trig_opens[h],
              ctl.tot_trig_closes[h])
      ));
    end
  endtask

endclass
