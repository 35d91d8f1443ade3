// tb_dc_tests test body "fence": FENCE and FENCE.I handshakes, then random traffic with many fences
// (included in tb_dc_tests).
task automatic test_fence();
  dc_op o;
  dc_op f;
  knobs_quiet();
  // FENCE with unacknowledged stores parks and completes after the acknowledges
  k_sb_ready_pct = 0;
  run_op(new_op(0, LSU_STORE, 2, CacheBase + 32'h800, 32'h1));
  run_op(new_op(0, LSU_STORE, 2, DtcmBase + 32'h10, 32'h2));
  f = new_op(0, LSU_FENCE, 0, 0);
  push(0, f);
  wait_cycles(40);
  expect_status(f, LSU_PARKED, "FENCE with buffered stores");
  if (f.done) fail("fence", "FENCE completed with unacknowledged stores");
  k_sb_ready_pct = 100;
  wait_op(f, 2000);
  wait_cycles(5);
  f = new_op(0, LSU_FENCE, 0, 0);
  run_op(f);
  expect_status(f, LSU_DONE, "FENCE without buffered stores");
  // FENCE waits for its own hart's stores only: another hart's store is issued and its
  // acknowledge is slow
  if (N >= 2) begin
    k_sb_lat_min = 150;
    k_sb_lat_max = 150;
    run_op(new_op(1, LSU_STORE, 2, CacheBase + 32'h840, 32'h5));
    wait_cycles(10);
    if (all_stores_acked()) fail("fence", "store of hart 2 acknowledged too early for the test");
    f = new_op(0, LSU_FENCE, 0, 0);
    run_op(f);
    expect_status(f, LSU_DONE, "FENCE with only another hart's store in flight");
    f = new_op(1, LSU_FENCE, 0, 0);
    push(1, f);
    wait_cycles(20);
    expect_status(f, LSU_PARKED, "FENCE of the hart whose store is in flight");
    if (f.done) fail("fence", "FENCE completed before its hart's store was acknowledged");
    wait_op(f, 2000);
    k_sb_lat_min = 4;
    k_sb_lat_max = 4;
  end
  // FENCE.I with and without a busy I-cache, with stores in flight
  for (int i = 0; i < 6; i++) begin
    k_busy_max   = (i < 2) ? 0 : 6;
    k_sb_lat_min = 30;
    k_sb_lat_max = 30;
    if (i % 2 == 1) run_op(new_op(0, LSU_STORE, 2, CacheBase + 32'h900, 32'h3));
    f = new_op(0, LSU_FENCE_I, 0, 0);
    run_op(f);
    expect_status(f, LSU_PARKED, "FENCE.I");
  end
  // FENCE.I of every hart at once: one invalidation at a time
  for (int h = 0; h < N; h++) push(h, new_op(h, LSU_FENCE_I, 0, 0));
  drain(5000, "FENCE.I of all harts");
  count("fence directed");
  // Random traffic with many fences
  knobs_default();
  w_fence  = 15;
  w_fencei = 8;
  w_store  = 35;
  run_random(300, N);
endtask
