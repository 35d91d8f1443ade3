// tb_dc_tests test body "interleave": line fills whose read data beats interleave at full rate
// (unit chapter, Memory ports, fill_req, and Fill path; included in tb_dc_tests). Up to four
// fills are in flight (F = min(N, Cfg.mshrs): one demand miss per hart), their beats may arrive
// interleaved in any order between fills, and the unit takes one beat per cycle, from any fill,
// in every cycle; each fill's beats come critical doubleword first.
// 1. Directed rounds (ilv_round), prefetcher off: each of F harts misses a cold line at a
//    random word (the lines in distinct sets, or in one set, filling both ways); the F fills are
//    held until every request is accepted, then their 4F beats are delivered in consecutive
//    cycles with no gap, round-robin over the fills or in a random order (in order within a
//    fill). Checked: each request's address is the load's doubleword (critical doubleword
//    first); each load completes before its fill's last beat (served from its critical beat,
//    not from the complete line); after its completion each hart loads the other seven words of
//    its line while the beats still arrive (fill-buffer hits and secondary misses, data from the
//    reference memory); every line is then in the data RAM with the reference data, requested
//    once, and all its words hit.
// 2. Request timing (ilv_timing), nothing held: F harts miss cold lines in consecutive cycles,
//    fill latency 20, every port ready. The chapter presents an entry's request from the cycle
//    after its allocation (the miss's W cycle) when no older request waits, with no spacing, so
//    the request of a load accepted in cycle t is presented in t + 3; the F bursts then
//    interleave (round-robin over the fills with a due beat). Data as in 1.
// 3. Streams (ilv_stream): every hart loads its own cold buffer word by word, beats interleaved
//    round-robin, fixed latency 20, the prefetcher on; then random traffic with random
//    interleaving, latencies and back-pressure. Data from the reference memory.

// Monitor: first presentation cycle of a fill request of a line.
bit ilv_mon;
longint ilv_req[addr_t];
longint ilv_last_beat[addr_t];

always @(posedge clk) begin
  #2;
  if (rst_n && ilv_mon) begin
    if (fill_req_valid && !ilv_req.exists(line_of(fill_req.addr)))
      ilv_req[line_of(fill_req.addr)] = cyc;
  end
end

// One directed round: F cold lines (one per hart), beats held, then delivered interleaved.
// order_kind: 0 round-robin over the fills, 1 random order; one_set: the lines share a set.
task automatic ilv_round(int unsigned r, int unsigned order_kind, bit one_set);
  int unsigned nf;
  addr_t l[4];
  int unsigned w[4];
  dc_op o[4];
  dc_op rest[$];
  dc_item q[4][$];
  int unsigned left[4];
  int unsigned nxt[4];
  longint t;
  longint first_t[4];
  longint last_t[4];
  int unsigned pick;
  mem_req_t rq;
  nf = (N < Cfg.mshrs) ? N : Cfg.mshrs;
  if (nf > 4) nf = 4;
  for (int j = 0; j < nf; j++) begin
    int unsigned st;
    // Distinct sets; with one_set the first two lines share one (both ways)
    st = 3 + 2 * r + (Sets / 4) * ((one_set && (j < 2)) ? 0 : j);
    l[j] = CacheBase + 32'h0038_0000 + WaySpan * (1 + r * 4 + j) + 32 * (st % Sets);
    w[j] = rnd(8);
    fill_hold[l[j]] = 1;
  end
  for (int j = 0; j < nf; j++) begin
    o[j] = new_op(j, LSU_LOAD, 2, l[j] + 4 * w[j]);
    push(j, o[j]);
  end
  t = cyc;
  while (fill_held.size() < 4 * nf) begin
    @(posedge clk);
    if (cyc - t > 1000) begin
      fail("ilv", $sformatf("round %0d: %0d of %0d fills requested", r, fill_held.size() / 4, nf));
      finish();
    end
  end
  // Critical doubleword first: each request names its load's doubleword
  for (int j = 0; j < nf; j++) begin
    dc_item tmp[$];
    held_beats(l[j], tmp);
    q[j] = tmp;
    if (q[j].size() != 4)
      fail("ilv", $sformatf("round %0d: fill of %08h has %0d beats", r, l[j], q[j].size()));
    else if (q[j][0].mreq.addr != dw_of(l[j] + 4 * w[j]))
      fail("ilv-critical", $sformatf(
           "round %0d: fill of %08h requested at %08h, the load reads %08h",
           r,
           l[j],
           q[j][0].mreq.addr,
           l[j] + 4 * w[j]
           ));
    left[j] = 4;
    nxt[j]  = 0;
  end
  // 4F consecutive cycles, one beat each
  t = cyc + 3;
  pick = 0;
  for (int i = 0; i < 4 * nf; i++) begin
    if (order_kind == 0) begin
      while (left[pick] == 0) pick = (pick + 1) % nf;
    end else begin
      do pick = rnd(nf); while (left[pick] == 0);
    end
    set_beat(q[pick][nxt[pick]], t + i);
    if (nxt[pick] == 0) first_t[pick] = t + i;
    last_t[pick] = t + i;
    nxt[pick]++;
    left[pick]--;
    if (order_kind == 0) pick = (pick + 1) % nf;
  end
  // Each hart, once completed, loads the other words of its line
  for (int j = 0; j < nf; j++) begin
    for (int k = 1; k < 8; k++) begin
      dc_op x;
      x = new_op(j, LSU_LOAD, 2, l[j] + 4 * ((w[j] + 3 * k) % 8));
      rest.push_back(x);
      push(j, x);
    end
  end
  for (int j = 0; j < nf; j++) wait_op(o[j], 1000);
  foreach (rest[i]) wait_op(rest[i], 2000);
  wait_cycles(20);
  for (int j = 0; j < nf; j++) begin
    // Served from its critical beat: the completion (registered, chosen among at most nf) within
    // nf + 3 cycles of the fill's first beat, whenever the rest of the line comes later
    if (o[j].t_cpl > first_t[j] + nf + 3)
      fail("ilv-critical", $sformatf(
           "round %0d: %s completed at %0d, its fill's first beat at %0d, last at %0d",
           r,
           o[j].sprint(),
           o[j].t_cpl,
           first_t[j],
           last_t[j]
           ));
    if (last_t[j] > first_t[j] + nf + 3) ilv_n_early++;
    if (!ram_holds(l[j], line_ref(l[j])))
      fail("ilv-line", $sformatf(
           "round %0d: %08h not in the data RAM with the reference data", r, l[j]));
    if (fills_of(l[j]) != 1)
      fail("ilv-refill", $sformatf(
           "round %0d: %0d fill requests of %08h, expected 1", r, fills_of(l[j]), l[j]));
    for (int k = 0; k < 8; k++) begin
      dc_op x;
      x = new_op(j, LSU_LOAD, 2, l[j] + 4 * k);
      run_op(x);
      expect_status(x, LSU_DONE, $sformatf("round %0d: line %08h after its fill", r, l[j]));
    end
  end
  drain(3000, "interleave round");
  count(one_set ? "ilv round one set" : "ilv round");
endtask

// Loads whose fill's last beat came after the bound of their completion (the check of the
// critical beat discriminates).
int unsigned ilv_n_early;

// Request timing: F harts miss in consecutive cycles; each request presented three cycles after
// its load's acceptance.
task automatic ilv_timing(int unsigned r);
  int unsigned nf;
  addr_t l[4];
  dc_op o[4];
  nf = (N < Cfg.mshrs) ? N : Cfg.mshrs;
  if (nf > 4) nf = 4;
  ilv_req.delete();
  ilv_mon = 1;
  for (int j = 0; j < nf; j++) begin
    l[j] = CacheBase + 32'h003C_0000 + WaySpan * (1 + r);
    l[j] += 32 * ((5 + 2 * r + (Sets / 4) * j) % Sets);
    o[j] = new_op(j, LSU_LOAD, 2, l[j] + 4 * rnd(8));
    push(j, o[j]);
  end
  for (int j = 0; j < nf; j++) wait_op(o[j], 1000);
  ilv_mon = 0;
  for (int j = 0; j < nf; j++) begin
    if (!ilv_req.exists(l[j]))
      fail("ilv-request", $sformatf("run %0d: no fill request of %08h", r, l[j]));
    else if (ilv_req[l[j]] != o[j].t_acc + 3)
      fail("ilv-request", $sformatf(
           "run %0d: %s accepted at %0d (W at %0d): fill request presented at %0d, expected %0d",
           r,
           o[j].sprint(),
           o[j].t_acc,
           o[j].t_acc + 2,
           ilv_req[l[j]],
           o[j].t_acc + 3
           ));
  end
  for (int j = 0; j < nf; j++) begin
    for (int k = 0; k < 8; k++) run_op(new_op(j, LSU_LOAD, 2, l[j] + 4 * k));
    if (!ram_holds(l[j], line_ref(l[j])))
      fail("ilv-line", $sformatf(
           "run %0d: %08h not in the data RAM with the reference data", r, l[j]));
  end
  drain(3000, "interleave request timing");
  count("ilv request timing");
endtask

task automatic ilv_stream();
  localparam int unsigned Words = 256;
  knobs_quiet();
  k_fixed_lat = 1;
  k_fill_ilv = 1;
  k_rr_issue = 1;
  k_refetch = 0;
  prefetch_enable = 1;
  for (int h = 0; h < N; h++) begin
    for (int i = 0; i < Words; i++)
    push(h, new_op(h, LSU_LOAD, 2, CacheBase + 32'h0050_0000 + 4 * Words * h + 4 * i));
  end
  drain(60000, "interleaved streams");
  count("ilv streams");
  knobs_default();
  k_fill_ilv = 2;
  k_lat_min = 2;
  k_lat_max = 20;
  k_beat_gap_pct = 0;
  w_cache = 80;
  run_random(400, N);
  count("ilv random traffic");
endtask

task automatic test_interleave();
  knobs_quiet();
  prefetch_enable = 0;
  k_cpl_ready_pct = 100;
  // 1. Directed rounds: round-robin and random orders, distinct sets and (two ways) one set
  for (int r = 0; r < 12; r++) begin
    ilv_round(r, r % 2, (r >= 8) && (Cfg.dc_ways >= 2) && (r < 10));
  end
  info($sformatf(
       "interleave: %0d loads completed while their fill's later beats were due", ilv_n_early));
  if (ilv_n_early == 0) fail("ilv-critical", "no fill's last beat came after the completion bound");
  // 2. Request timing: fill ready always, 20 cycles to the first beat, round-robin beats
  k_fixed_lat = 1;
  k_fill_ilv  = 1;
  for (int r = 0; r < 4; r++) ilv_timing(r);
  k_fixed_lat = 0;
  k_fill_ilv  = 0;
  // 3. Streams and random traffic
  ilv_stream();
endtask
