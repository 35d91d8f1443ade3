// idscp_top_buserr_test: store bus errors at the top level, on the control core and on every
// compute hart of the configuration (server-main: firmware buserr_cc_4, program buserr_cmp_4 on
// harts 1..4; bring-up: buserr_cc_2, buserr_cmp_2 on harts 1 and 2; code of the compute harts
// in external memory; constants of buserr_test.h).
// * Control core (control-core chapter, data accesses): six posted register-bus stores answered
//   with an error (CTQ PUSH without a transfer, SCRUB_COUNT, an EMU hole, an unassigned window
//   of each segment, a byte store): no trap, INTC BUSERR bit 0 and mip bit 18 set, polled with
//   interrupts off, then one CcLocalBusErr interrupt per store with interrupts on; the stored
//   registers unchanged. The firmware checks each step.
// * Compute harts (D-cache, interrupt-controller and integration chapters): one store per hart
//   to cacheable segment 8, whose AXI write this class answers with SLVERR, and one to device
//   segment 9, answered with DECERR: the stores retire without a trap, the acknowledge error
//   sets the hart's BUSERR bit and its store bus-error interrupt (mip bit 17), one per store;
//   the AXI manager's EMU record (source AXI, uncorrected, hart, address, syndrome: cause,
//   write, source SB) is checked by the firmware; the control core takes no interrupt for them.
// This class checks: the verdicts and result words (base test), the interrupts each hart took
// and that it took no other trap (the retire streams against the reference model, which takes
// the interrupts the design takes), two write transactions per compute hart answered with an
// error, and the external words of the failed stores unchanged ("an acknowledge with an error
// updates nothing"). The model performs every retired store; for the failed ones its memory is
// set back to the contents before the store before the end-of-test comparison with the AXI
// memory.
class idscp_top_buserr_test extends idscp_top_sys_test;

  // buserr_test.h
  localparam word_t CachedBase = 32'h8006_0000;
  localparam word_t DeviceBase = 32'h9000_2000;
  localparam word_t RangeBytes = 32'h400;
  localparam word_t HartStride = 32'h40;
  localparam int unsigned CcStores = 6;
  localparam int unsigned CmpStores = 2;
  // Contents of the target words before the stores (written into both memories).
  localparam bit [7:0] FillByte = 8'hC3;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no programs for %0d harts", n));
    cc_prog = $sformatf("buserr_cc_%0d", n);
    cmp_prog = $sformatf("buserr_cmp_%0d", n);
    cmp_entry = CmpEntryExt;
    hart_mask = ((1 << n) - 1) << 1;
    max_cycles = 600000;
  endfunction

  function word_t target(int unsigned h, int unsigned k);
    return (k == 0 ? CachedBase : DeviceBase) + HartStride * h;
  endfunction

  function void fill_targets();
    for (int unsigned h = 1; h <= env.cfg.num_cmp_harts; h++) begin
      for (int unsigned k = 0; k < CmpStores; k++) begin
        for (int unsigned b = 0; b < 4; b++) env.mem.write8(target(h, k) + b, FillByte);
      end
    end
  endfunction

  // Write errors in the AXI memory only: the model cannot know that a retired store fails.
  virtual task before_release();
    env.axi_mem.add_error({8'h00, CachedBase}, {8'h00, RangeBytes}, AXI_ERR_SLVERR, 1'b0, 1'b1);
    env.axi_mem.add_error({8'h00, DeviceBase}, {8'h00, RangeBytes}, AXI_ERR_DECERR, 1'b0, 1'b1);
    fill_targets();
    for (int unsigned h = 1; h <= env.cfg.num_cmp_harts; h++) begin
      for (int unsigned k = 0; k < CmpStores; k++) begin
        for (int unsigned b = 0; b < 4; b++)
        env.axi_mem.write_byte({8'h00, target(h, k) + b}, FillByte);
      end
    end
  endtask

  function void check_traps();
    void'(idscp_report::check(
        sys_sb.irq_taken[0] == CcStores && env.sb.traps[0] == CcStores,
        name,
        $sformatf(
            "control core: %0d interrupts, %0d traps; expected %0d of each (one per store)",
            sys_sb.irq_taken[0],
            env.sb.traps[0],
            CcStores)
    ));
    for (int unsigned h = 1; h <= env.cfg.num_cmp_harts; h++) begin
      void'(idscp_report::check(
          sys_sb.irq_taken[h] == CmpStores && env.sb.traps[h] == CmpStores,
          name,
          $sformatf(
              "hart %0d: %0d interrupts, %0d traps; expected %0d of each (one per store)",
              h,
              sys_sb.irq_taken[h],
              env.sb.traps[h],
              CmpStores)
      ));
    end
  endfunction

  function void check_axi_errors();
    int unsigned n_err[MaxHarts];
    foreach (n_err[h]) n_err[h] = 0;
    foreach (env.axi_sb.writes[i]) begin
      idscp_axim_txn t = env.axi_sb.writes[i];
      int unsigned   h = t.axi_id[idscp_pkg::AxiIdW-4-:idscp_pkg::HartIdW];
      if (t.resp != idscp_axi_pkg::AXI_RESP_OKAY && h < MaxHarts) n_err[h]++;
    end
    for (int unsigned h = 1; h <= env.cfg.num_cmp_harts; h++) begin
      void'(idscp_report::check(
          n_err[h] == CmpStores,
          name,
          $sformatf(
              "hart %0d: %0d AXI writes answered with an error, expected %0d",
              h,
              n_err[h],
              CmpStores)
      ));
    end
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    check_traps();
    check_axi_errors();
    // The failed stores updated nothing: the end-of-test comparison expects the old contents.
    fill_targets();
  endtask

endclass
