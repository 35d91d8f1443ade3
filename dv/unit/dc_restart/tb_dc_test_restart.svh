// tb_dc_tests test body "restart": restart pulses of a hart in its current epoch (included in
// tb_dc_tests).
// 1. Hart 1 parks on a cacheable miss whose fill is held; it restarts while the fill is in flight;
//    hart 2 keeps loading every word of a line of the same set, before, during and after the
//    fill's write (data checked against the reference memory, every load must finish). No
//    completion of the cancelled load may follow; with two ways the refill is still installed
//    (hart 1's next load of that line hits).
// 2. Hart 1 parks on a device load whose response is held and restarts; the late response
//    completes nothing; the hart's next device load gets its own data.
// 3. Random traffic of all harts with restarts of hart 1 in between, then random traffic.
task automatic test_restart();
  dc_op o;
  dc_op o1;
  addr_t la;
  addr_t lb;
  int unsigned nf;
  longint t_end;
  knobs_quiet();
  prefetch_enable = 0;
  if (N < 2) begin
    fail("restart", "the test needs two harts");
    return;
  end
  // Line A (hart 2) and line B (hart 1) map to the same set.
  la = CacheBase + 32'h9000;
  lb = la + WaySpan;
  for (int i = 0; i < 8; i++) run_op(new_op(1, LSU_LOAD, 2, la + 4 * i));
  wait_cycles(10);
  o1 = new_op(1, LSU_LOAD, 2, la + 8);
  run_op(o1);
  expect_status(o1, LSU_DONE, "line A warm");
  // Hart 1 misses line B; its fill is held for 150 cycles.
  k_lat_min = 150;
  k_lat_max = 150;
  nf = fills_of(lb);
  o = new_op(0, LSU_LOAD, 2, lb + 20);
  push(0, o);
  while (fills_of(lb) == nf) @(posedge clk);
  k_lat_min = 4;
  k_lat_max = 4;
  wait_cycles(5);
  if (parked[0] != o) fail("restart", $sformatf("%s did not park on its miss", o.sprint()));
  restart_pulse(0);
  count("restart parked miss");
  // Hart 2 loads line A until well after the fill's write.
  t_end = cyc + 250;
  while (cyc < t_end) begin
    if (pending[1].size() < 2) push(1, new_op(1, LSU_LOAD, 2, la + 4 * rnd(8)));
    @(posedge clk);
  end
  drain(3000, "hart 2 hitting the set of the restarted hart's refill");
  if (Cfg.dc_ways > 1) begin
    o1 = new_op(0, LSU_LOAD, 2, lb + 20);
    run_op(o1);
    expect_status(o1, LSU_DONE, "line B installed by the refill of the restarted hart");
    o1 = new_op(1, LSU_LOAD, 2, la + 28);
    run_op(o1);
    expect_status(o1, LSU_DONE, "line A still cached next to line B");
  end
  if (fills_of(lb) != nf + 1) fail("restart", "line B refilled again");
  // Device load held, restart, then a new device load of the hart.
  k_lat_min = 120;
  k_lat_max = 120;
  o = new_op(0, LSU_LOAD, 2, DevBase + 32'h40);
  push(0, o);
  while (!unc_req_valid) @(posedge clk);
  wait_cycles(5);
  k_lat_min = 4;
  k_lat_max = 4;
  if (parked[0] != o) fail("restart", $sformatf("%s did not park", o.sprint()));
  restart_pulse(0);
  count("restart parked device load");
  o1 = new_op(0, LSU_LOAD, 2, DevBase + 32'h80);
  run_op(o1, 2000);
  drain(3000, "device load after a restart");
  // Random traffic of every hart; hart 1 restarts three times with nothing of it in X, M or W
  // (the pipeline answers such requests with commit = 0, which this bench does not model), parked
  // or not.
  for (int h = 0; h < N; h++) gen_budget[h] = 200;
  k_harts = N;
  repeat (3) begin
    bit busy;
    wait_cycles(100);
    gate[0] = 1;
    do begin
      @(posedge clk);
      busy = 0;
      for (int d = 0; d <= 3; d++) begin
        busy |= acc_op.exists(cyc - d) && (acc_op[cyc-d].hart == 1);
      end
    end while (busy);
    restart_pulse(0);
    gate[0] = 0;
  end
  drain(200 * 400 + 20000, "random traffic with restarts of an idle hart");
  knobs_default();
  run_random(200, N);
endtask
