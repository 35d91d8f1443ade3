// tb_dc_tests test body "victim": two fills of one set written back to back, and the refills they
// cost (included in tb_dc_tests). Victim and allocation rules of the unit chapter (write stage): a
// fill takes an invalid way, else the round-robin way, and a way with a fill write in flight
// counts as valid; a fill's valid bit is set one cycle after its RAM write and the line is never
// filled twice. So two fills of one empty set take two different ways when the set has two, and
// the second replaces the first when the cache is direct-mapped.
// For each distance d = 1 .. 8 cycles between the last beats of the two fills (the beats of both
// bursts interleaved on the fill port as needed, one beat per cycle), in a set of its own: hart 1
// misses line A and hart 2 line B of the same set; both fills' beats are held until both requests
// are accepted and then delivered so that A's last beat comes d cycles before B's. Afterwards B
// and then A are loaded again. The expected W status of each load (DONE for a line the set holds,
// PARKED for a miss) and the number of fill requests (AXI read bursts) of each line come from a
// model of the set built from these rules; the prefetcher is disabled, so every fill request is a
// refill of one of the two lines. One extra refill fails the test.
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
endtask

// Delivers the held beats of line l's fill at the cycles given, in beat order.
function automatic void release_fill(addr_t l, longint when[4]);
  int unsigned k;
  int unsigned key;
  k = 0;
  for (int i = 0; i < fill_held.size(); i++) begin
    if (line_of(fill_held[i].mreq.addr) != l) continue;
    fill_held[i].t = when[k];
    key = {
      8'd1, 8'(fill_held[i].mrsp.hart), 8'(fill_held[i].mrsp.epoch), 8'(fill_held[i].mrsp.tag)
    };
    if (!id_last.exists(key) || (id_last[key] < when[k])) id_last[key] = when[k];
    k++;
    fill_held.delete(i);
    i--;
  end
  if (k != 4) fail("victim", $sformatf("%0d held beats of line %08h, expected 4", k, l));
  fill_hold.delete(l);
endfunction
