// tb_dc_tests test body "errors": SECDED and tag parity errors in the arrays, poisoned and error
// fills, port errors, TCM poison, precise faults, firewall events, atomics (included in
// tb_dc_tests).
task automatic warm_line(addr_t l);
  dc_op o;
  o = new_op(0, LSU_LOAD, 2, l);
  run_op(o);
  wait_cycles(10);
  o = new_op(0, LSU_LOAD, 2, l + 4);
  run_op(o);
  expect_status(o, LSU_DONE, "warm line hit");
endtask

// Compute AMOs and SCs are write attempts: to the ITCM or to the private DTCM window each one
// takes a precise fault 7 with exactly one firewall event; an LR there is a read (no event), and
// an AMO or SC elsewhere outside the DTCM is a plain access fault. The expected event count is
// this list's, checked against the events matched at fw_err_o and the model's count.
task automatic test_fw_atomics();
  dc_op o;
  int unsigned fw0;
  int unsigned ev0;
  int unsigned n_exp;
  lsu_op_e ops[9] = '{LSU_AMO, LSU_AMO, LSU_SC, LSU_LR, LSU_AMO, LSU_SC, LSU_LR, LSU_AMO, LSU_SC};
  addr_t adr[9] = '{
      ItcmBase + 32'h44,
      ItcmBase + 32'h48,
      ItcmBase + 32'h4c,
      ItcmBase + 32'h50,
      DtcmBase + fw_window.base,
      DtcmBase + fw_window.base + 4,
      DtcmBase + fw_window.base + 8,
      DevBase + 32'h10,
      CacheBase + 32'h104
  };
  bit fw[9] = '{1, 1, 1, 0, 1, 1, 0, 0, 0};
  fw0   = n_fw_req;
  ev0   = n_fw_ev;
  n_exp = 0;
  for (int i = 0; i < 9; i++) begin
    o = new_op(0, ops[i], 2, adr[i], 32'h5a + i, 0, (i == 1) ? AMO_SWAP : AMO_ADD);
    run_op(o);
    // An LR of the window is an ordinary DTCM LR; every other access here faults in W.
    if (!((ops[i] == LSU_LR) && in_window(adr[i]))) expect_status(o, LSU_FAULT, "fw atomic");
    if (fw[i]) n_exp++;
  end
  wait_cycles(4);
  if ((n_fw_ev - ev0 != n_exp) || (n_fw_req - fw0 != n_exp))
    fail("fw-atomic", $sformatf(
         "%0d firewall events and %0d model firewall faults for %0d AMO / SC write attempts",
         n_fw_ev - ev0,
         n_fw_req - fw0,
         n_exp
         ));
  count("fw atomic directed");
endtask

task automatic test_errors();
  dc_op o;
  dc_op o2;
  addr_t l;
  int unsigned nf;
  int unsigned ne;
  int unsigned b;
  knobs_quiet();
  prefetch_enable = 0;
  k_err_strict = 1;
  // SECDED single-bit error
  l = CacheBase + 32'h5000;
  warm_line(l);
  if (!find_line(l)) begin
    fail("inject", $sformatf("line %08h not found in the data RAM (layout 8 x 39 bits)", l));
  end else begin
    b = rnd(39);
    flip_data(3, b, 1);
    o = new_op(0, LSU_LOAD, 2, l + 12);
    expect_err(SEV_CORRECTED, l + 12, 1);
    run_op(o);
    expect_status(o, LSU_DONE, "single-bit error");
    check_err_done("single-bit error");
    flip_data(3, b, 1);
    count("ecc single");
    // SECDED double-bit error: replay as a miss
    nf = fills_of(l);
    b  = rnd(38);
    flip_data(5, b, 2);
    o = new_op(0, LSU_LOAD, 2, l + 20);
    expect_err(SEV_UNCORRECTED, l + 20, 1);
    run_op(o);
    expect_status(o, LSU_PARKED, "double-bit error");
    check_err_done("double-bit error");
    if (fills_of(l) != nf + 1) fail("ecc-double", "no refill after a double-bit error");
    wait_cycles(10);
    o = new_op(0, LSU_LOAD, 2, l + 20);
    run_op(o);
    expect_status(o, LSU_DONE, "hit after double-bit replay");
    count("ecc double");
  end
  // Tag parity error
  l = CacheBase + 32'h6040;
  warm_line(l);
  if (!find_line(l)) begin
    fail("inject", $sformatf("line %08h not found in the data RAM", l));
  end else begin
    nf = fills_of(l);
    g_ramacc.tag_flip(loc_bank, loc_way, loc_row, 0);
    o = new_op(0, LSU_LOAD, 2, l + 8);
    expect_err(SEV_CORRECTED, l + 8, 0);
    run_op(o);
    expect_status(o, LSU_PARKED, "tag parity error");
    check_err_done("tag parity");
    if (fills_of(l) != nf + 1) fail("tag-parity", "no refill after a tag parity error");
    count("tag parity");
  end
  // Poisoned fill, committed load: fault, logged, not allocated
  l  = PoisonBase;
  nf = fills_of(l);
  o  = new_op(0, LSU_LOAD, 2, l + 8);
  expect_err(SEV_DEFERRED, l + 8, 0);
  run_op(o);
  check_err_done("poisoned fill");
  wait_cycles(10);
  o = new_op(0, LSU_LOAD, 2, l + 4);
  expect_err(SEV_DEFERRED, l + 8, 0);
  run_op(o);
  expect_status(o, LSU_PARKED, "load after a poisoned fill (line not allocated)");
  check_err_done("poisoned fill again");
  if (fills_of(l) != nf + 2) fail("poison", "poisoned line was allocated");
  count("poison committed");
  // Poisoned fill for a killed load: no fault, error logged for every fill, nothing allocated
  l = PoisonBase + 32;
  k_err_strict = 0;
  nf = fills_of(l);
  ne = errs_at(SEV_DEFERRED, l + 16);
  o = new_op(0, LSU_LOAD, 2, l + 16);
  o.force_kill = 1;
  run_op(o);
  wait_cycles(100);
  if (errs_at(SEV_DEFERRED, l + 16) - ne != fills_of(l) - nf)
    fail("poison-killed", $sformatf(
         "%0d fills of the poisoned line, %0d events",
         fills_of(
             l
         ) - nf,
         errs_at(
             SEV_DEFERRED, l + 16
         ) - ne
         ));
  info($sformatf("killed poisoned load: %0d fill(s) started", fills_of(l) - nf));
  // Parked poisoned load cancelled by an epoch change while its fill is in flight
  k_lat_min = 40;
  k_lat_max = 40;
  nf = fills_of(l);
  ne = errs_at(SEV_DEFERRED, l + 16);
  o = new_op(0, LSU_LOAD, 2, l + 16);
  push(0, o);
  while (fills_of(l) == nf) @(posedge clk);
  wait_cycles(3);
  bump_epoch(0);
  wait_cycles(100);
  if (errs_at(SEV_DEFERRED, l + 16) - ne != 1)
    fail("poison-cancelled", "poisoned fill of a cancelled load not logged once");
  k_lat_min = 4;
  k_lat_max = 4;
  nf = fills_of(l);
  o = new_op(0, LSU_LOAD, 2, l);
  run_op(o);
  expect_status(o, LSU_PARKED, "good word of a poisoned line (not allocated)");
  if (fills_of(l) != nf + 1) fail("poison", "poisoned line allocated");
  count("poison killed / cancelled");
  wait_cycles(20);
  k_err_strict = 1;
  // Read error on a fill (every beat) and shortened completion
  for (int i = 0; i < 2; i++) begin
    o = new_op(0, LSU_LOAD, 2, ErrBase + 32 * i + 24);
    expect_err(SEV_DEFERRED, ErrBase + 32 * i + 24, 0);
    run_op(o);
    check_err_done("fill error");
  end
  // Error response on one beat: the good doublewords are delivered, the bad one faults, the
  // line is not allocated (each load refills; each fill logs its first bad beat)
  l  = ErrBase + 64;
  nf = fills_of(l);
  o  = new_op(0, LSU_LOAD, 2, l + 4);
  expect_err(SEV_DEFERRED, l + 16, 0);
  run_op(o);
  check_err_done("error beat, good doubleword");
  o = new_op(0, LSU_LOAD, 2, l + 20);
  expect_err(SEV_DEFERRED, l + 16, 0);
  run_op(o);
  check_err_done("error beat, bad doubleword");
  if (fills_of(l) != nf + 2) fail("fill-error", "line with an error beat was allocated");
  count("fill error beat");
  // Poison of one hart's load is precise to that hart: another hart's load of a good
  // doubleword of the same line, and a third hart's load elsewhere, complete normally
  if (N >= 2) begin
    k_err_strict = 0;
    o = new_op(0, LSU_LOAD, 2, PoisonBase + 12);
    o2 = new_op(1, LSU_LOAD, 2, PoisonBase + 4);
    push(0, o);
    push(1, o2);
    if (N >= 3) push(2, new_op(2, LSU_LOAD, 2, CacheBase + 32'h5800));
    wait_op(o, 3000);
    wait_op(o2, 3000);
    drain(3000, "poison on one hart");
    if (o.w_status == LSU_DONE) fail("poison", $sformatf("%s retired", o.sprint()));
    count("poison one hart");
    wait_cycles(20);
    k_err_strict = 1;
  end
  // Store write error, uncached, register and fast-page errors, TCM poison
  run_op(new_op(0, LSU_STORE, 2, SbErrBase, 32'h5555_aaaa));
  wait_stores(2000, "write error");
  wait_cycles(10);
  if (!st_cnt.exists("bus_err_irq")) fail("bus-err", "no bus_err_irq for a write error");
  run_op(new_op(0, LSU_LOAD, 2, NcBase + 32'h1000));
  run_op(new_op(0, LSU_LOAD, 2, SharedRegBase + 32'h800));
  run_op(new_op(0, LSU_STORE, 2, SharedRegBase + 32'h800, 32'h1));
  run_op(new_op(0, LSU_LOAD, 1, FastPageBase + 32'h40));
  run_op(new_op(0, LSU_STORE, 0, FastPageBase + 32'h40, 32'h1));
  // A TCM load parks (its data arrives after W); the poisoned word faults its completion
  o = new_op(0, LSU_LOAD, 2, DtcmBase + 32'h100);
  run_op(o);
  expect_status(o, LSU_PARKED, "poisoned DTCM load issued from X");
  if (!st_cnt.exists("cpl CL_TCM_LD fault")) fail("tcm-poison", "no faulting TCM load completion");
  o = new_op(0, LSU_LR, 2, DtcmBase + 32'h104);
  run_op(o);
  // Precise faults and firewall events
  run_op(new_op(0, LSU_STORE, 2, ItcmBase + 32'h40, 32'h1));
  run_op(new_op(0, LSU_STORE, 1, DtcmBase + fw_window.base + 8, 32'h1));
  run_op(new_op(0, LSU_LOAD, 2, DtcmBase + fw_window.base + 8));
  run_op(new_op(0, LSU_LOAD, 2, ClosedBase));
  run_op(new_op(0, LSU_STORE, 2, PrivRegBase + 4, 32'h1));
  run_op(new_op(0, LSU_LOAD, 2, AxisRegBase));
  run_op(new_op(0, LSU_LOAD, 2, 32'h0030_0000));
  run_op(new_op(0, LSU_LOAD, 2, DtcmBase + Cfg.dtcm_bytes));
  run_op(new_op(0, LSU_AMO, 2, CacheBase + 32'h100, 32'h1, 0, AMO_ADD));
  run_op(new_op(0, LSU_SC, 2, NcBase, 32'h1));
  test_fw_atomics();
  // Atomics: LR/SC success and failure, reservation cleared by another hart's store, AMO
  o = new_op(0, LSU_LR, 2, DtcmBase + 32'h40);
  run_op(o);
  o = new_op(0, LSU_SC, 2, DtcmBase + 32'h40, 32'h1234);
  run_op(o);
  if (o.rsp_word != 0) fail("sc", "SC after LR failed");
  o = new_op(0, LSU_SC, 2, DtcmBase + 32'h40, 32'h5678);
  run_op(o);
  if (o.rsp_word != 1) fail("sc", "second SC succeeded");
  if (N >= 2) begin
    run_op(new_op(0, LSU_LR, 2, DtcmBase + 32'h44));
    run_op(new_op(1, LSU_STORE, 0, DtcmBase + 32'h45, 32'h99));
    wait_stores(2000, "reservation clear");
    o = new_op(0, LSU_SC, 2, DtcmBase + 32'h44, 32'h1);
    run_op(o);
    if (o.rsp_word != 1) fail("sc", "SC succeeded after another hart's store to the word");
  end
  for (int i = 0; i < 9; i++) begin
    run_op(new_op(0, LSU_AMO, 2, DtcmBase + 32'h48, $urandom, 0, amo_op_e'(i)));
  end
  run_op(new_op(0, LSU_LOAD, 2, DtcmBase + 32'h48));
  count("atomics directed");
  drain(5000, "errors directed");
  k_err_strict = 0;
  // Random traffic with injection
  knobs_default();
  k_inject = 1;
  run_random(300, N);
endtask
