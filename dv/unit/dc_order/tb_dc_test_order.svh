// tb_dc_tests test body "order": store merging, forwarding, overlap waits, fills against issued
// stores, then random traffic on few doublewords (included in tb_dc_tests).
task automatic test_order();
  dc_op o;
  dc_op st_e;
  dc_op ld;
  addr_t d;
  addr_t e;
  int unsigned n0;
  addr_t l;
  knobs_quiet();
  k_refetch = 2;
  // Merging: the head entry (dword E) is stuck on the port; three stores to dword D merge.
  e = CacheBase + 32'h2000;
  d = CacheBase + 32'h2100;
  k_sb_ready_pct = 0;
  st_e = new_op(0, LSU_STORE, 2, e, 32'h1111_1111);
  run_op(st_e);
  push(0, new_op(0, LSU_STORE, 0, d + 1, 32'h0000_00aa));
  push(0, new_op(0, LSU_STORE, 1, d + 2, 32'h0000_bbcc));
  o = new_op(0, LSU_STORE, 2, d + 4, 32'hdead_beef);
  run_op(o);
  push(0, new_op(0, LSU_STORE, 2, DevBase + 32'h40, 32'h0102_0304));
  o = new_op(0, LSU_STORE, 0, DevBase + 32'h41, 32'h0000_0055);
  run_op(o);
  wait_cycles(5);
  n0 = sb_log.size();
  k_sb_ready_pct = 100;
  wait_stores(2000, "merging");
  if (sb_log.size() - n0 != 4) begin
    fail("merge", $sformatf(
         "%0d store-buffer writes, expected 4 (E, merged D, 2 device)", sb_log.size() - n0));
  end else begin
    if ((sb_log[n0+1].addr != d) || (sb_log[n0+1].size != 3) || (sb_log[n0+1].wstrb != 8'hfe))
      fail("merge", $sformatf("merged write %p", sb_log[n0+1]));
    if ((sb_log[n0+2].addr != DevBase + 32'h40) || (sb_log[n0+3].addr != DevBase + 32'h41))
      fail("merge", "device stores merged or out of order");
  end
  count("merge directed");
  // Forwarding: own store covered by one entry -> DONE; partial overlap -> PARKED.
  k_sb_ready_pct = 0;
  run_op(new_op(0, LSU_STORE, 2, e, 32'h2222_2222));
  run_op(new_op(0, LSU_STORE, 2, d + 4, 32'h1234_5678));
  wait_cycles(4);
  ld = new_op(0, LSU_LOAD, 2, d + 4);
  run_op(ld);
  expect_status(ld, LSU_DONE, "forwarding");
  ld = new_op(0, LSU_LOAD, 0, d + 6, 0, 1);
  run_op(ld);
  expect_status(ld, LSU_DONE, "forwarding byte");
  run_op(new_op(0, LSU_STORE, 0, d + 9, 32'h77));
  wait_cycles(4);
  ld = new_op(0, LSU_LOAD, 2, d + 8);
  push(0, ld);
  wait_cycles(40);
  expect_status(ld, LSU_PARKED, "partial overlap");
  if (ld.done) fail("overlap", "partially overlapping load completed before the acknowledge");
  // Other hart overlapping an unacknowledged entry waits.
  if (N >= 2) begin
    o = new_op(1, LSU_LOAD, 2, d + 4);
    push(1, o);
    wait_cycles(40);
    if (o.done) fail("overlap", "other hart's overlapping load completed before the ack");
  end
  k_sb_ready_pct = 100;
  wait_op(ld, 2000);
  if (N >= 2) wait_op(o, 2000);
  wait_stores(2000, "forwarding");
  count("forward directed");
  // Other hart's device and non-cacheable loads overlapping a buffered store wait too.
  if (N >= 2) begin
    for (int i = 0; i < 2; i++) begin
      addr_t a;
      a = (i == 0) ? DevBase + 32'h80 : NcBase + 32'h80;
      k_sb_ready_pct = 0;
      run_op(new_op(0, LSU_STORE, 2, e, 32'h3333_3333));
      run_op(new_op(0, LSU_STORE, 2, a, 32'habcd_1234));
      wait_cycles(4);
      o = new_op(1, LSU_LOAD, 2, a);
      push(1, o);
      wait_cycles(60);
      if (o.done)
        fail("overlap-uncached", $sformatf(
             "%s completed while hart 1's store to it waits", o.sprint()));
      k_sb_ready_pct = 100;
      wait_op(o, 2000);
      wait_stores(2000, "uncached overlap");
    end
    count("uncached overlap directed");
  end
  // Fill overlapping an issued, unacknowledged store.
  if (N >= 2) begin
    k_perf_ack_pct = 100;
    k_sb_lat_min = 80;
    k_sb_lat_max = 80;
    k_lat_min = 3;
    k_lat_max = 3;
    l = CacheBase + 32'h3000;
    n0 = sb_reqs;
    run_op(new_op(0, LSU_STORE, 2, l, 32'hcafe_f00d));
    while (sb_reqs == n0) @(posedge clk);
    wait_cycles(2);
    ld = new_op(1, LSU_LOAD, 2, l + 8);
    run_op(ld);
    wait_cycles(10);
    o = new_op(1, LSU_LOAD, 2, l);
    run_op(o);
    wait_stores(2000, "fill against store");
    run_op(new_op(1, LSU_LOAD, 2, l));
    run_op(new_op(0, LSU_LOAD, 2, l));
    count("fill vs store directed");
  end
  drain(5000, "order directed");
  // Random traffic on few doublewords with a slow store port.
  knobs_default();
  k_small_pool = 1;
  k_sb_ready_pct = 30;
  w_amo = 2;
  w_lr = 1;
  w_sc = 1;
  w_fault = 1;
  w_dev = 10;
  w_dtcm = 20;
  run_random(500, N);
  k_sb_ready_pct = 80;
  k_perf_ack_pct = 100;
  run_random(300, N);
endtask
