// tb_dc_tests test body "victim": fills of one set and the refills they cost (included in
// tb_dc_tests). Victim and allocation rules of the unit chapter (write stage): a fill takes an
// invalid way, else the round-robin way, and a way with a fill write in flight counts as valid; a
// fill's valid bit is set one cycle after its RAM write and the line is never filled twice.
// 1. Empty set: two fills of one empty set take two different ways when the set has two, and the
//    second replaces the first when the cache is direct-mapped. For each distance d = 1 .. 8
//    cycles between the last beats of the two fills (the beats of both bursts interleaved on the
//    fill port as needed, one beat per cycle), in a set of its own: hart 1 misses line A and hart
//    2 line B of the same set; both fills' beats are held until both requests are accepted and
//    then delivered so that A's last beat comes d cycles before B's. Afterwards B and then A are
//    loaded again. The expected W status of each load (DONE for a line the set holds, PARKED for
//    a miss) and the number of fill requests (AXI read bursts) of each line come from a model of
//    the set built from these rules; the prefetcher is disabled, so every fill request is a
//    refill of one of the two lines. One extra refill fails the test.
// 2. Full set (victim_full_set): every way of a set holds a line, then two more lines of the set
//    miss with their last beats d = 1 .. 8 cycles apart, with back-pressure on the fill port and
//    on lsu_cpl; then every line is loaded again, each miss a refill into the full set. The model
//    keeps the line of every way and the round-robin pointer: each fill into a full set replaces
//    the pointer's way and moves the pointer to the next way. The chapter does not fix the
//    pointer's position before the first replacement, so the first victim may be any way (it is
//    read from the data RAMs); every later victim follows from the rules. After every fill the
//    line's data RAM row must equal the reference line in the predicted way, and no line may be
//    held by two ways; every word of every line is loaded (data from the reference memory).
// 3. Random traffic (victim_random): loads and stores of every hart over Ways + 2 lines in each
//    of two sets, with random latencies, back-pressure on every port, kills and flushes; then
//    every word of every line is loaded, and no line may be held by two ways.
task automatic test_victim();
  addr_t la;
  addr_t lb;
  addr_t set_lines[$];  // model: lines the set holds, one per way
  int unsigned exp_fills[addr_t];
  int unsigned fills0;
  int unsigned held;
  longint t0;
  longint when_a[4];
  longint when_b[4];
  longint c;
  dc_op oa;
  dc_op ob;
  dc_op o;
  addr_t order[2];
  knobs_quiet();
  prefetch_enable = 0;
  k_harts = N;
  if (N < 2) begin
    fail("victim", "the test needs two harts");
    return;
  end
  for (int unsigned d = 1; d <= 8; d++) begin
    la = CacheBase + 32'h0020_0000 + 32 * (2 * d + 1);
    lb = la + WaySpan;
    fills0 = fill_reqs;
    exp_fills.delete();
    exp_fills[la] = 0;
    exp_fills[lb] = 0;
    set_lines.delete();
    fill_hold[la] = 1;
    fill_hold[lb] = 1;
    oa = new_op(0, LSU_LOAD, 2, la + 8);
    ob = new_op(1, LSU_LOAD, 2, lb + 20);
    push(0, oa);
    push(1, ob);
    t0 = cyc;
    do begin
      @(posedge clk);
      held = fill_held.size();
      if (cyc - t0 > 500) begin
        fail("victim", $sformatf("d = %0d: the fills of %08h and %08h were not requested", d, la, lb
             ));
        finish();
      end
    end while (held < 8);
    // A's beats in four consecutive cycles; B's last beat d cycles after A's, its other beats in
    // the latest free cycles before it.
    c = cyc + 10;
    for (int i = 0; i < 4; i++) when_a[i] = c + i;
    when_b[3] = c + 3 + d;
    c = when_b[3] - 1;
    for (int i = 2; i >= 0; i--) begin
      while ((c >= when_a[0]) && (c <= when_a[3])) c--;
      when_b[i] = c;
      c--;
    end
    release_fill(la, when_a);
    release_fill(lb, when_b);
    info($sformatf(
         "victim d = %0d: set of %08h and %08h, last beats at %0d and %0d",
         d,
         la,
         lb,
         when_a[3],
         when_b[3]
         ));
    // Model: the fill of A (last beat first), then the fill of B
    order[0] = la;
    order[1] = lb;
    foreach (order[k]) begin
      exp_fills[order[k]]++;
      if (set_lines.size() < Cfg.dc_ways) set_lines.push_back(order[k]);
      else set_lines[0] = order[k];
    end
    wait_op(oa, 1000);
    wait_op(ob, 1000);
    wait_cycles(30);
    // Loads of B, then of A: a hit answers DONE, a miss parks and refills the line
    order[0] = lb;
    order[1] = la;
    foreach (order[k]) begin
      bit present;
      present = 0;
      foreach (set_lines[j]) if (set_lines[j] == order[k]) present = 1;
      o = new_op(k == 0 ? 1 : 0, LSU_LOAD, 2, order[k] + 4 * (d % 8));
      run_op(o);
      expect_status(o, present ? LSU_DONE : LSU_PARKED, $sformatf(
                    "victim d = %0d: load of line %08h (%s)",
                    d,
                    order[k],
                    present ? "held by the set" : "replaced"
                    ));
      if (!present) begin
        exp_fills[order[k]]++;
        if (set_lines.size() < Cfg.dc_ways) set_lines.push_back(order[k]);
        else set_lines[0] = order[k];
      end
      wait_cycles(20);
    end
    foreach (exp_fills[l]) begin
      if (fills_of(l) != exp_fills[l])
        fail("victim-refills", $sformatf(
             "d = %0d: %0d fill requests of line %08h, the victim rules give %0d",
             d,
             fills_of(
                 l
             ),
             l,
             exp_fills[l]
             ));
    end
    if (fill_reqs - fills0 != exp_fills[la] + exp_fills[lb])
      fail("victim-refills", $sformatf(
           "d = %0d: %0d fill requests in all, expected %0d",
           d,
           fill_reqs - fills0,
           exp_fills[la] + exp_fills[lb]
           ));
    count("victim two fills of one set");
  end
  drain(3000, "victim");
  victim_full_set();
  victim_random();
endtask


// Way of line l in the data RAMs (-1 when no way holds it); a line in two ways fails.
function automatic int way_of(addr_t l, string what);
  int unsigned m;
  m = ram_ways(l, line_ref(l));
  if ($countones(m) > 1) begin
    fail("victim-twice", $sformatf("%s: line %08h held by the ways %b", what, l, m));
  end
  for (int w = 0; w < Cfg.dc_ways; w++) if (m[w]) return w;
  return -1;
endfunction

// Loads every word of line l (hart h, one after the other): each must answer DONE (the line is
// cached) and return the reference data (checked by the bench).
task automatic victim_load_line(int unsigned h, addr_t l, string what);
  dc_op o;
  for (int i = 0; i < 8; i++) begin
    o = new_op(h, LSU_LOAD, 2, l + 4 * i);
    run_op(o);
    expect_status(o, LSU_DONE, what);
  end
endtask

task automatic victim_full_set();
  localparam int unsigned W = Cfg.dc_ways;
  addr_t base;
  addr_t old_l[$];
  addr_t la;
  addr_t lb;
  addr_t way_line[W];  // model: line of each way (0: none)
  bit way_ok[W];
  int unsigned ptr;  // model: round-robin pointer (the next victim of a full set)
  int unsigned exp_fills[addr_t];
  int unsigned fills0;
  int unsigned held;
  int w;
  longint t0;
  longint when_a[4];
  longint when_b[4];
  longint c;
  dc_op oa;
  dc_op ob;
  dc_op o;
  addr_t order[$];
  string what;
  if (N < 2) begin
    fail("victim", "the test needs two harts");
    return;
  end
  knobs_quiet();
  prefetch_enable  = 0;
  k_fill_ready_pct = 40;
  k_cpl_ready_pct  = 60;
  for (int unsigned d = 1; d <= 8; d++) begin
    base   = CacheBase + 32'h0024_0000 + 32 * (2 * d + 2);
    fills0 = fill_reqs;
    exp_fills.delete();
    old_l.delete();
    for (int i = 0; i < W; i++) begin
      old_l.push_back(base + WaySpan * i);
      way_ok[i] = 0;
    end
    la = base + WaySpan * W;
    lb = base + WaySpan * (W + 1);
    exp_fills[la] = 0;
    exp_fills[lb] = 0;
    // Fill the set: one line per way, each into an invalid way (which one is not fixed).
    foreach (old_l[i]) begin
      exp_fills[old_l[i]] = 1;
      o = new_op(i % 2, LSU_LOAD, 2, old_l[i] + 4 * (d % 8));
      run_op(o);
      expect_status(o, LSU_PARKED, $sformatf("full set d = %0d: first load of %08h", d, old_l[i]));
      wait_cycles(20);
      w = way_of(old_l[i], "full set warm-up");
      if (w < 0) begin
        fail("victim-way", $sformatf(
             "d = %0d: line %08h not in the data RAMs after its fill", d, old_l[i]));
      end else if (way_ok[w]) begin
        fail(
            "victim-way", $sformatf(
            "d = %0d: line %08h replaced %08h, the set had an invalid way", d, old_l[i], way_line[w]
            ));
      end else begin
        way_ok[w]   = 1;
        way_line[w] = old_l[i];
      end
    end
    foreach (old_l[i]) victim_load_line(i % 2, old_l[i], "full set warm line");
    // Two misses into the full set, the last beats d cycles apart.
    fill_hold[la] = 1;
    fill_hold[lb] = 1;
    oa = new_op(0, LSU_LOAD, 2, la + 8);
    ob = new_op(1, LSU_LOAD, 2, lb + 20);
    push(0, oa);
    push(1, ob);
    t0 = cyc;
    do begin
      @(posedge clk);
      held = fill_held.size();
      if (cyc - t0 > 1000) begin
        fail("victim", $sformatf(
             "full set d = %0d: the fills of %08h and %08h were not requested", d, la, lb));
        finish();
      end
    end while (held < 8);
    c = cyc + 10;
    for (int i = 0; i < 4; i++) when_a[i] = c + i;
    when_b[3] = c + 3 + d;
    c = when_b[3] - 1;
    for (int i = 2; i >= 0; i--) begin
      while ((c >= when_a[0]) && (c <= when_a[3])) c--;
      when_b[i] = c;
      c--;
    end
    release_fill(la, when_a);
    release_fill(lb, when_b);
    info($sformatf(
         "victim full set d = %0d: lines %08h and %08h into the full set of %08h", d, la, lb, base
         ));
    wait_op(oa, 2000);
    wait_op(ob, 2000);
    wait_cycles(30);
    // First victim: any way (pointer position not fixed); the second fill takes the next way.
    // Direct-mapped, the second fill replaces the first in the only way.
    w = 0;
    if (W > 1) begin
      w = way_of(la, "full set first fill");
      if (w < 0) begin
        fail("victim-way", $sformatf("full set d = %0d: line %08h not written", d, la));
        w = 0;
      end
    end
    ptr = w;
    exp_fills[la]++;
    way_line[ptr] = la;
    ptr = (ptr + 1) % W;
    exp_fills[lb]++;
    way_line[ptr] = lb;
    ptr = (ptr + 1) % W;
    for (int i = 0; i < W; i++) begin
      if (way_of(way_line[i], "full set second fill") != i)
        fail("victim-way", $sformatf(
             "full set d = %0d: way %0d does not hold %08h (round-robin victim of the %s fill)",
             d,
             i,
             way_line[i],
             (way_line[i] == lb) ? "second" : "first"
             ));
    end
    // Loads of every line, newest first: a hit answers DONE, a miss parks and refills the line
    // into the round-robin way.
    order.delete();
    order.push_back(lb);
    order.push_back(la);
    foreach (old_l[i]) order.push_back(old_l[i]);
    order.push_back(lb);
    foreach (order[k]) begin
      bit present;
      present = 0;
      foreach (way_line[j]) if (way_line[j] == order[k]) present = 1;
      what = $sformatf(
          "full set d = %0d: load of line %08h (%s)",
          d,
          order[k],
          present ? "held by the set" : "replaced"
      );
      o = new_op(k % 2, LSU_LOAD, 2, order[k] + 4 * ((d + k) % 8));
      run_op(o);
      expect_status(o, present ? LSU_DONE : LSU_PARKED, what);
      if (!present) begin
        exp_fills[order[k]]++;
        way_line[ptr] = order[k];
        wait_cycles(20);
        w = way_of(order[k], what);
        if (w != int'(ptr))
          fail("victim-way", $sformatf(
               "%s: refilled into way %0d, the round-robin way is %0d", what, w, ptr));
        ptr = (ptr + 1) % W;
      end
      victim_load_line(k % 2, order[k], what);
      wait_cycles(10);
    end
    foreach (exp_fills[l]) begin
      if (fills_of(l) != exp_fills[l])
        fail("victim-refills", $sformatf(
             "full set d = %0d: %0d fill requests of line %08h, the victim rules give %0d",
             d,
             fills_of(
                 l
             ),
             l,
             exp_fills[l]
             ));
    end
    count("victim two fills of a full set");
  end
  drain(5000, "victim full set");
endtask

// Random traffic over Ways + 2 lines in each of two sets: the sets are full and replace lines
// all the time, with fills, store updates and stale fills interleaved.
task automatic victim_random();
  localparam addr_t RBase = CacheBase + 32'h0028_0000;
  addr_t lines[$];
  addr_t a;
  int unsigned sz;
  dc_op o;
  knobs_default();
  k_inv_pm = 0;  // a line is never in two ways only while nothing is invalidated
  prefetch_enable = 1;
  for (int s = 0; s < 2; s++) begin
    for (int i = 0; i < Cfg.dc_ways + 2; i++)
    lines.push_back(RBase + 32 * (5 + 6 * s) + WaySpan * i);
  end
  for (int h = 0; h < N; h++) begin
    for (int n = 0; n < 300; n++) begin
      sz = rnd(3);
      a  = lines[rnd(lines.size())] + rnd(32);
      a  = a & ~((32'd1 << sz) - 1);
      o  = new_op(h, pct(75) ? LSU_LOAD : LSU_STORE, sz, a, $urandom, pct(50));
      push(h, o);
    end
  end
  k_harts = N;
  drain(300 * 400 + 20000, "victim random");
  knobs_quiet();
  foreach (lines[i]) begin
    void'(way_of(lines[i], "victim random"));
    for (int k = 0; k < 8; k++) run_op(new_op(i % N, LSU_LOAD, 2, lines[i] + 4 * k));
    void'(way_of(lines[i], "victim random, line loaded again"));
  end
  drain(3000, "victim random, every line loaded");
  count("victim random traffic");
endtask
