// tb_dc_tests test body "flush": kills and flushes at a high rate, epoch changes with accesses in
// flight, reset under traffic (included in tb_dc_tests).
task automatic test_flush();
  dc_op o;
  dc_op o2;
  int unsigned nf;
  addr_t l;
  // Random traffic with many kills and flushes
  k_kill_pct = 25;
  k_flush_pct = 60;
  k_spont_flush_pm = 80;
  run_random(300, N);
  // Epoch changes with parked requests in flight
  knobs_quiet();
  k_lat_min = 40;
  k_lat_max = 40;
  k_rb_ready_pct = 100;
  // (1) issued uncached load, stale response in flight, new load of the restarted hart
  o = new_op(0, LSU_LOAD, 2, NcBase + 32'h10);
  push(0, o);
  while (!o.issued) @(posedge clk);
  wait_cycles(5);
  bump_epoch(0);
  k_lat_min = 5;
  k_lat_max = 5;
  o2 = new_op(0, LSU_LOAD, 2, NcBase + 32'h20);
  run_op(o2);
  wait_cycles(60);
  count("epoch uncached issued");
  // (2) parked uncached load not yet issued (it waits for its hart's buffered store): cancelled,
  // never issued (a request on the unc port would find no parked load)
  k_sb_ready_pct = 0;
  run_op(new_op(0, LSU_STORE, 2, NcBase + 32'h38, 32'h1357_9bdf));
  o = new_op(0, LSU_LOAD, 2, NcBase + 32'h30);
  push(0, o);
  while (parked[0] != o) @(posedge clk);
  wait_cycles(5);
  if (unc_req_valid) fail("epoch", "uncached load presented before its hart's store drained");
  bump_epoch(0);
  wait_cycles(5);
  k_sb_ready_pct = 100;
  wait_stores(2000, "store before the cancelled uncached load");
  wait_cycles(60);
  run_op(new_op(0, LSU_LOAD, 2, NcBase + 32'h34));
  count("epoch uncached not issued");
  // (2b) parked uncached load presented on a port that does not accept: the request stays
  // until accepted, its late response completes nothing, then a new load of the hart runs
  k_unc_ready_pct = 0;
  o = new_op(0, LSU_LOAD, 2, NcBase + 32'h3c);
  push(0, o);
  while (!unc_req_valid) @(posedge clk);
  wait_cycles(3);
  bump_epoch(0);
  if (stale_op[0] != o) fail("epoch", $sformatf("%s not seen on the unc port", o.sprint()));
  wait_cycles(5);
  if (!unc_req_valid) fail("epoch", "presented uncached request withdrawn");
  k_unc_ready_pct = 100;
  o2 = new_op(0, LSU_LOAD, 2, NcBase + 32'h40);
  run_op(o2);
  if (stale_op[0] != null) fail("epoch", "presented uncached request never accepted");
  count("epoch uncached presented");
  // (3) parked cacheable load on a fill: the fill still completes into the cache
  k_lat_min = 40;
  k_lat_max = 40;
  l = CacheBase + 32'h7000;
  nf = fills_of(l);
  o = new_op(0, LSU_LOAD, 2, l + 4);
  push(0, o);
  while (fills_of(l) == nf) @(posedge clk);
  wait_cycles(3);
  bump_epoch(0);
  wait_cycles(80);
  if (N >= 2) begin
    o2 = new_op(1, LSU_LOAD, 2, l + 8);
    run_op(o2);
    expect_status(o2, LSU_DONE, "line filled for a cancelled load");
  end
  count("epoch fill");
  // (4) register access in flight, then a new register access of the restarted hart
  o = new_op(0, LSU_LOAD, 2, SharedRegBase + 32'h104);
  push(0, o);
  while (!o.issued) @(posedge clk);
  bump_epoch(0);
  k_lat_min = 3;
  k_lat_max = 3;
  run_op(new_op(0, LSU_LOAD, 2, SharedRegBase + 32'h108));
  count("epoch register");
  // (5) committed stores still drain after an epoch change
  k_sb_ready_pct = 0;
  run_op(new_op(0, LSU_STORE, 2, CacheBase + 32'h7100, 32'h4242));
  run_op(new_op(0, LSU_STORE, 2, DevBase + 32'h10, 32'h4343));
  bump_epoch(0);
  k_sb_ready_pct = 100;
  wait_stores(2000, "stores after epoch change");
  drain(5000, "epoch directed");
  // Reset in the middle of traffic, twice
  knobs_default();
  k_inject = 1;
  for (int i = 0; i < 2; i++) begin
    for (int h = 0; h < N; h++) gen_budget[h] = 300;
    wait_cycles(1500 + rnd(1000));
    info("reset under traffic");
    do_reset(3);
    count("reset under traffic");
    drain(200000, "traffic after reset");
  end
endtask
