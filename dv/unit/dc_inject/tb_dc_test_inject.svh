// tb_dc_tests test body "inject": error injection controls of the data and tag arrays, store-update
// corrections, a poisoned fill of a load cancelled by a restart, TCM poison of a killed load
// (included in tb_dc_tests). Every err_o event must be the expected one (strict mode, except around
// the poisoned fill); expected events follow from the injected codeword bits.
task automatic arm_data(int unsigned bit_a, bit two, int unsigned bit_b);
  inj_data = '{
      armed: 1'b1,
      two: two,
      bit_a: idscp_pkg::InjBitW'(bit_a),
      bit_b: idscp_pkg::InjBitW'(bit_b)
  };
endtask

task automatic arm_tag(int unsigned bit_a);
  inj_tag = '{armed: 1'b1, two: 1'b0, bit_a: idscp_pkg::InjBitW'(bit_a), bit_b: '0};
endtask

// Waits for the done pulse of an armed control and checks that there was exactly one.
task automatic wait_inj_done(bit tag, int unsigned cnt0, string what);
  longint t0;
  t0 = cyc;
  while ((tag ? inj_tag.armed : inj_data.armed) && (cyc - t0 < 2000)) @(posedge clk);
  wait_cycles(5);
  if ((tag ? inj_tag_done_cnt : inj_data_done_cnt) != cnt0 + 1) begin
    fail(
        "inj-done", $sformatf(
        "%s: %0d done pulses, 1 expected", what, (tag ? inj_tag_done_cnt : inj_data_done_cnt) - cnt0
        ));
  end
endtask

task automatic test_inject();
  localparam int unsigned TagW = 27 - $clog2(Sets);
  dc_op o;
  addr_t l;
  int unsigned nf;
  int unsigned c0;
  knobs_quiet();
  prefetch_enable = 0;
  k_err_strict = 1;
  // Single-bit flip of word 0 of a fill: the load of word 0 is corrected and logged.
  l = CacheBase + 32'hA000;
  c0 = inj_data_done_cnt;
  arm_data(5, 0, 0);
  run_op(new_op(0, LSU_LOAD, 2, l + 4));
  wait_inj_done(0, c0, "fill, single bit");
  o = new_op(0, LSU_LOAD, 2, l);
  expect_err(SEV_CORRECTED, l, 1);
  run_op(o);
  expect_status(o, LSU_DONE, "injected single-bit error");
  check_err_done("injected single-bit error");
  count("inject data single");
  // Double-bit flip (a data and a check bit): invalidated, replayed as a miss, logged.
  l  = CacheBase + 32'hA400;
  c0 = inj_data_done_cnt;
  arm_data(3, 1, 36);
  run_op(new_op(0, LSU_LOAD, 2, l + 4));
  wait_inj_done(0, c0, "fill, double bit");
  nf = fills_of(l);
  o  = new_op(0, LSU_LOAD, 2, l);
  expect_err(SEV_UNCORRECTED, l, 1);
  run_op(o);
  expect_status(o, LSU_PARKED, "injected double-bit error");
  check_err_done("injected double-bit error");
  if (fills_of(l) != nf + 1) fail("inject", "no refill after an injected double-bit error");
  wait_cycles(10);
  o = new_op(0, LSU_LOAD, 2, l);
  run_op(o);
  expect_status(o, LSU_DONE, "hit after the double-bit replay");
  count("inject data double");
  // Tag bit and tag parity bit of a fill: parity error at the next lookup, invalidated, refilled.
  for (int i = 0; i < 2; i++) begin
    l  = CacheBase + 32'hA800 + 32'h40 * i;
    c0 = inj_tag_done_cnt;
    arm_tag((i == 0) ? 2 : TagW);
    run_op(new_op(0, LSU_LOAD, 2, l + 4));
    wait_inj_done(1, c0, "fill tag");
    nf = fills_of(l);
    o  = new_op(0, LSU_LOAD, 2, l + 8);
    expect_err(SEV_CORRECTED, l + 8, 0);
    run_op(o);
    expect_status(o, LSU_PARKED, "injected tag parity error");
    check_err_done("injected tag parity error");
    if (fills_of(l) != nf + 1) fail("inject", "no refill after an injected tag parity error");
    wait_cycles(10);
    o = new_op(0, LSU_LOAD, 2, l + 12);
    run_op(o);
    expect_status(o, LSU_DONE, "hit after the tag parity replay");
  end
  count("inject tag");
  // An index past the codeword flips nothing (done still pulses).
  l  = CacheBase + 32'hAC00;
  c0 = inj_data_done_cnt;
  arm_data(50, 0, 0);
  run_op(new_op(0, LSU_LOAD, 2, l + 4));
  wait_inj_done(0, c0, "index past the codeword");
  o = new_op(0, LSU_LOAD, 2, l);
  run_op(o);
  expect_status(o, LSU_DONE, "no flip for an index past the codeword");
  check_err_done("index past the codeword");
  // Store update: the flip lands in the store's word (word 2); the next update of that
  // doubleword corrects it while merging and reports it on err_upd_o; loads then see no error.
  l = CacheBase + 32'hB000;
  run_op(new_op(0, LSU_LOAD, 2, l + 4));
  wait_cycles(10);
  o = new_op(0, LSU_LOAD, 2, l + 8);
  run_op(o);
  expect_status(o, LSU_DONE, "line warm for the store update");
  c0 = inj_data_done_cnt;
  arm_data(11, 0, 0);
  run_op(new_op(0, LSU_STORE, 1, l + 10, 32'h0000_5a5a));
  wait_stores(2000, "store update with injection");
  wait_inj_done(0, c0, "store update");
  err_upd_log.delete();
  run_op(new_op(N - 1, LSU_STORE, 0, l + 13, 32'h0000_00c3));
  wait_stores(2000, "second store update");
  wait_cycles(20);
  if (err_upd_log.size() != 1) begin
    fail("err-upd", $sformatf("%0d err_upd_o events, 1 expected", err_upd_log.size()));
  end else begin
    err_event_t e;
    e = err_upd_log[0];
    if ((e.src != ERR_SRC_DC) || (e.sev != SEV_CORRECTED) || (e.addr != l + 8) ||
        (e.hart != hart_id_t'(N)) || (e.syndrome[6:0] == 0) || (e.syndrome[15:7] != 0)) begin
      fail("err-upd", $sformatf(
           "err_upd_o %s, expected corrected at %08h hart %0d", ev_s(e), l + 8, N));
    end
  end
  for (int i = 0; i < 4; i++) begin
    o = new_op(0, LSU_LOAD, 2, l + 4 * i);
    run_op(o);
    expect_status(o, LSU_DONE, "load after the corrected store update");
  end
  check_err_done("after the corrected store update");
  count("inject store update");
  // Poisoned fill of a load cancelled by a restart while its fill is in flight: logged once, no
  // completion, the line not allocated (the next load misses again).
  k_err_strict = 0;
  l = PoisonBase + 32;
  nf = fills_of(l);
  c0 = errs_at(SEV_DEFERRED, l + 16);
  k_lat_min = 60;
  k_lat_max = 60;
  o = new_op(0, LSU_LOAD, 2, l + 16);
  push(0, o);
  while (fills_of(l) == nf) @(posedge clk);
  k_lat_min = 4;
  k_lat_max = 4;
  wait_cycles(5);
  if (parked[0] != o) fail("poison-restart", $sformatf("%s did not park", o.sprint()));
  restart_pulse(0);
  wait_cycles(120);
  if (errs_at(SEV_DEFERRED, l + 16) - c0 != 1) begin
    fail("poison-restart", "poisoned fill of a load cancelled by a restart not logged once");
  end
  nf = fills_of(l);
  o  = new_op(0, LSU_LOAD, 2, l);
  run_op(o);
  expect_status(o, LSU_PARKED, "good word of a poisoned line after a restart (not allocated)");
  if (fills_of(l) != nf + 1) fail("poison-restart", "poisoned line allocated");
  wait_cycles(20);
  k_err_strict = 1;
  count("poison restart");
  // TCM poison: a killed load takes no fault and completes nothing; a committed one faults.
  o = new_op(0, LSU_LOAD, 2, DtcmBase + 32'h100);
  o.force_kill = 1;
  run_op(o);
  wait_cycles(20);
  o = new_op(0, LSU_LOAD, 2, DtcmBase + 32'h100);
  run_op(o);
  expect_status(o, LSU_PARKED, "poisoned DTCM load");
  if (!st_cnt.exists("cpl CL_TCM_LD fault")) fail("tcm-poison", "no faulting TCM load completion");
  drain(5000, "inject directed");
  k_err_strict = 0;
  knobs_default();
  run_random(200, N);
endtask
