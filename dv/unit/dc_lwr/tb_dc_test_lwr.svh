// tb_dc_tests test body "lwr": the line-write register of the fill path (unit chapter, Fill path
// and its hazards; included in tb_dc_tests). An MSHR entry frees when its last beat arrives and
// its line moves into the line-write register, which offers it to the arrays' write stage; store
// update rows win the write port, so a burst of store acknowledges (held by the bench and
// released in consecutive cycles) keeps a line waiting in the register.
// 0. Calibration: the cycles from a store acknowledge to its store update's row in the data RAM
//    (measured, so that the bursts below start their row writes right after a fill's last beat).
// 1. Hit in the register (lwr_hit), for four burst offsets: every MSHR holds a fill whose beats
//    are held; hart 1 gets its critical beat and misses one more line, which must wait for an
//    MSHR (no fill request while every entry is in use); hart 2 gets its critical beat and loads
//    words of hart 1's first line L while its last beats arrive and the line waits in the
//    register behind the store updates. Checked: every load of L whose M stage falls between L's
//    last beat and L's array write answers DONE with the reference data (fill-buffer hit on the
//    register); L is requested once; the waiting miss's request is presented within 8 cycles of
//    L's last beat (the entry freed at the last beat: at most 3 cycles for the replay to win X,
//    2 to W, 1 to the request register), before L is in the array when the register held it that
//    long. Needs Cfg.mshrs harts.
// 2. Store acknowledge and stale marking while the line waits (lwr_stale), for acknowledge offsets
//    k = -4 .. 12 cycles from the last beat, once with the line alone and once behind a second
//    fill that occupies the register first (the line then waits in its MSHR): hart 1 stores to L
//    (the acknowledge held, the store performed in memory only at the acknowledge, so L's fill
//    data predates it), hart 2 misses L and then loads its words, the stored doubleword among
//    them, before, during and after the acknowledge. Checked by the reference model: no load
//    accepted after the acknowledge returns L's old bytes. Rules: a marking (two cycles after the
//    acknowledge) in or before the last beat's cycle drops the line (never written); a written
//    line was granted no later than the marking's cycle (its old data in the RAM at most two
//    cycles after the marking); behind a fill, a last beat of L while the register holds the
//    other line in hold or write (before its show cycle, the first in which the RAM holds it)
//    leaves L waiting in its MSHR entry (so L is written after the other line), and a marking
//    in that wait drops L (such a run must occur); hart 2 adds three store-update rows to the
//    burst; at the end L is in the data RAM with the store's bytes (after a reload that refills
//    it if it was dropped), requested once when it was written (the store update merged the
//    store) and twice when it was dropped. Both outcomes must occur for a marking after the last
//    beat.
// 3. Random traffic (lwr_random) of every hart over 4 lines in each of 4 sets, stores
//    acknowledged at short latencies and performed at the acknowledge, fill beats interleaved
//    at random, back-pressure on every port, the prefetcher on.

// Monitor: first cycle in which a data RAM row holds a given line value, and first cycle in which
// a fill request of a line is presented.
bit lwr_mon;
logic [255:0] mon_val[addr_t];
longint mon_seen[addr_t];
longint req_first[addr_t];
longint req_acc[addr_t][$];  // cycles of the accepted fill requests of each line

always @(posedge clk) begin
  #2;
  if (rst_n && lwr_mon) begin
    foreach (mon_val[l]) if (!mon_seen.exists(l) && ram_holds(l, mon_val[l])) mon_seen[l] = cyc;
    if (fill_req_valid && !req_first.exists(line_of(fill_req.addr)))
      req_first[line_of(fill_req.addr)] = cyc;
    if (fill_req_valid && fill_req_ready) req_acc[line_of(fill_req.addr)].push_back(cyc);
  end
end

function automatic void mon_reset();
  mon_val.delete();
  mon_seen.delete();
  req_first.delete();
  req_acc.delete();
endfunction

// Line of set st with tag tg (tag 0 is the hold and calibration lines', every run has its own
// tags, so no line is filled in two runs).
function automatic addr_t lwr_line(int unsigned tg, int unsigned st);
  return CacheBase + 32'h0030_0000 + WaySpan * tg + 32 * (st % Sets);
endfunction

// Start of a run: the cache invalidated, the hold lines warm again (and line sx of the run's set).
task automatic lwr_prepare(addr_t s[3], addr_t sx);
  inv_req = 1;
  wait_cycles(5);
  foreach (s[i]) warm_line(s[i]);
  warm_line(sx);
endtask

// Commits a word store of hart h and waits until its store-buffer write is accepted (its
// acknowledge is held: k_sb_hold).
task automatic lwr_store(int unsigned h, addr_t a, word_t v);
  int unsigned n0;
  n0 = sb_held.size();
  run_op(new_op(h, LSU_STORE, 2, a, v));
  while (sb_held.size() == n0) @(posedge clk);
endtask

// Waits until n fill requests of lines in fill_hold are held (4 beats each).
task automatic lwr_wait_held(int unsigned n, string what);
  longint t0;
  t0 = cyc;
  while (fill_held.size() < 4 * n) begin
    @(posedge clk);
    if (cyc - t0 > 1000) begin
      fail("lwr", $sformatf("%s: %0d of %0d held fills requested", what, fill_held.size() / 4, n));
      finish();
    end
  end
endtask

// Cycles from a store acknowledge to the store update's row in the data RAM.
int unsigned lwr_upd_lat;

task automatic lwr_calibrate(addr_t s);
  logic [255:0] v;
  longint t;
  word_t d;
  d = 32'h5117_0000;
  warm_line(s);
  k_sb_hold = 1;
  lwr_store(0, s + 8, d);
  v = line_ref(s);
  v[64+:32] = d;
  mon_reset();
  mon_val[s] = v;
  lwr_mon = 1;
  t = cyc + 5;
  release_sb(t);
  k_sb_hold = 0;
  wait_stores(200, "calibration store");
  wait_cycles(10);
  lwr_mon = 0;
  if (!mon_seen.exists(s)) begin
    fail("lwr", "calibration: the store update never wrote its row");
    lwr_upd_lat = 5;
  end else lwr_upd_lat = int'(mon_seen[s] - t);
  info($sformatf("lwr: store acknowledge to its row in the data RAM: %0d cycles", lwr_upd_lat));
endtask

// Loads of L by hart 2 in the window of one lwr_hit run: the DONE answers of those whose M stage
// was after L's last beat and before L was in the array.
int unsigned lwr_hits_total;

task automatic lwr_hit(int o, int unsigned tg, addr_t s[3]);
  addr_t l;
  addr_t l5;
  addr_t m[$];
  dc_item q[$];
  dc_item q2[$];
  dc_op ol[$];
  dc_op o1;
  dc_op o5;
  longint c;
  longint f;
  longint seen;
  int unsigned nh;
  int unsigned nm;
  addr_t sx[4];
  nm = Cfg.mshrs;
  l  = lwr_line(tg, 9);
  l5 = lwr_line(tg, 17);
  for (int j = 1; j < nm; j++) m.push_back(lwr_line(tg, 9 + 2 * j));
  for (int i = 0; i < 4; i++) sx[i] = lwr_line(tg + 1, 9) + 8 * i;
  lwr_prepare(s, sx[0]);
  // Hold stores: three to lines of other sets and four to a line in L's set (whose updates hold
  // the set from their lookup to their write), acknowledged later in a burst.
  k_sb_hold = 1;
  for (int i = 0; i < 4; i++) lwr_store(0, sx[i], 32'h3100_0000 + 32'(i) + 32'(o << 8));
  for (int i = 0; i < 3; i++) lwr_store(0, s[i], 32'h3200_0000 + 32'(i) + 32'(o << 8));
  // Every MSHR gets a held fill
  fill_hold[l] = 1;
  foreach (m[j]) fill_hold[m[j]] = 1;
  o1 = new_op(0, LSU_LOAD, 2, l + 4);
  push(0, o1);
  foreach (m[j]) push(j + 1, new_op(j + 1, LSU_LOAD, 2, m[j] + 16));
  lwr_wait_held(nm, $sformatf("lwr hit o = %0d", o));
  // Hart 1: critical beat of L, then a miss that finds no free MSHR
  held_beats(l, q);
  set_beat(q[0], cyc + 3);
  wait_op(o1, 500);
  mon_reset();
  lwr_mon = 1;
  o5 = new_op(0, LSU_LOAD, 2, l5 + 12);
  push(0, o5);
  wait_cycles(25);
  if (req_first.exists(l5))
    fail("lwr-mshr", $sformatf("o = %0d: fill request of %08h with every MSHR in use", o, l5));
  if (o5.done) fail("lwr-mshr", $sformatf("o = %0d: %s done without an MSHR", o, o5.sprint()));
  // Hart 2: critical beat of its line, then loads of L's words
  held_beats(m[0], q2);
  set_beat(q2[0], cyc + 2);
  while (parked[1] != null) @(posedge clk);
  k_issue_pct = 50;
  for (int i = 0; i < 40; i++) begin
    dc_op x;
    x = new_op(1, LSU_LOAD, 2, l + 4 * ((i * 3) % 8));
    ol.push_back(x);
    push(1, x);
  end
  // L's last beats, then the store-update burst from the cycle after the last beat
  f = cyc + 12;
  set_beat(q[1], f - 2);
  set_beat(q[2], f - 1);
  set_beat(q[3], f);
  mon_val[l] = line_ref(l);
  release_sb(f + 1 - longint'(lwr_upd_lat) + o);
  k_sb_hold = 0;
  foreach (ol[i]) wait_op(ol[i], 2000);
  wait_cycles(20);
  // The waiting miss: its request within 8 cycles of L's last beat
  seen = mon_seen.exists(l) ? mon_seen[l] : -1;
  if (!req_first.exists(l5))
    fail("lwr-mshr", $sformatf("o = %0d: no fill request of %08h after %08h's last beat", o, l5, l
         ));
  else if (req_first[l5] > f + 8)
    fail("lwr-mshr", $sformatf(
         "o = %0d: fill request of %08h at %0d, %0d cycles after the last beat of %08h (%0d; %s)",
         o,
         l5,
         req_first[l5],
         req_first[l5] - f,
         l,
         f,
         (seen < 0) ? "not in the array" : $sformatf(
             "in the array from %0d", seen
         )
         ));
  if (seen < 0) fail("lwr", $sformatf("o = %0d: %08h never written into the data RAM", o, l));
  // Loads of L between its last beat and its array write: DONE from the register
  nh = 0;
  foreach (ol[i]) begin
    longint mc;
    mc = ol[i].t_acc + 1;
    if ((mc > f) && ((seen < 0) || (mc < seen))) begin
      if (!ol[i].w_seen || (ol[i].w_status != LSU_DONE))
        fail("lwr-hit", $sformatf(
             "o = %0d: %s in M at %0d (last beat %0d, array write seen %0d) answered %s",
             o,
             ol[i].sprint(),
             mc,
             f,
             seen,
             ol[i].w_status.name()
             ));
      else nh++;
    end
  end
  lwr_hits_total += nh;
  info($sformatf(
       "lwr hit o = %0d: %08h last beat %0d, in the RAM %0d, %0d loads served, miss requested %0d",
       o,
       l,
       f,
       seen,
       nh,
       req_first.exists(
           l5
       ) ? req_first[l5] : -1
       ));
  k_issue_pct = 100;
  // The other fills complete; every line once
  for (int j = 1; j < nm; j++) begin
    dc_item r[$];
    if (j == 1) r = q2;
    else held_beats(m[j-1], r);
    for (int b = (j == 1) ? 1 : 0; b < 4; b++) set_beat(r[b], cyc + 2 + 4 * j + b);
  end
  lwr_mon = 0;
  drain(3000, "lwr hit");
  if (fills_of(l) != 1)
    fail("lwr-refill", $sformatf("o = %0d: %0d fill requests of %08h, expected 1", o, fills_of(l), l
         ));
  count("lwr hit in the register");
endtask

// Outcomes of lwr_stale with a marking after the last beat; runs behind a fill in which the line
// waited in its MSHR, and those with the marking in that wait
int unsigned lwr_n_dropped;
int unsigned lwr_n_merged;
int unsigned lwr_n_waited;
int unsigned lwr_n_wait_marked;

task automatic lwr_stale(int k, bit behind, int unsigned tg, addr_t s[3]);
  addr_t l;
  addr_t l0;
  addr_t z;
  word_t zv;
  dc_item q[$];
  dc_item q0[$];
  dc_item zit;
  dc_op o1;
  dc_op o0;
  dc_op ol[$];
  longint c;
  longint f;
  longint mk;
  logic [255:0] old_v;
  bit written;
  bit waited;
  string bs;  // " (behind a fill)" in the messages of a run behind a fill
  addr_t sx;
  int unsigned extra;
  l  = lwr_line(tg, 9);
  l0 = lwr_line(tg, 19);
  sx = lwr_line(tg + 1, 9);
  z  = l + 24;
  lwr_prepare(s, sx);
  if (behind) bs = " (behind a fill)";
  else bs = "";
  zv = 32'h5A00_0000 + 32'(k + 16) + (behind ? 32'h0010_0000 : 32'h0);
  // The store to L first, then three hold stores (four consecutive store-buffer entries: four
  // different tags, so their acknowledges may come in any order)
  k_sb_hold = 1;
  k_perf_ack_pct = 100;
  lwr_store(0, z, zv);
  zit = sb_held[$];
  lwr_store(0, sx + 8, 32'h3300_0000 + 32'(k + 16));
  for (int i = 0; i < 2; i++) lwr_store(0, s[i], 32'h3400_0000 + 32'(i) + 32'(k << 8));
  // Three more of hart 2 (its own tags): six store-update rows in a row
  lwr_store(1, s[2] + 8, 32'h3500_0000 + 32'(k + 16));
  for (int i = 0; i < 2; i++) lwr_store(1, s[i] + 16, 32'h3600_0000 + 32'(i) + 32'(k << 8));
  // L's fill (data before the store) and, behind = 1, a fill of L0 that reaches the register first
  fill_hold[l] = 1;
  if (behind) fill_hold[l0] = 1;
  o1 = new_op(1, LSU_LOAD, 2, l + 4);
  push(1, o1);
  if (behind) begin
    o0 = new_op(0, LSU_LOAD, 2, l0);
    push(0, o0);
  end
  lwr_wait_held(behind ? 2 : 1, $sformatf("lwr stale k = %0d", k));
  old_v = line_ref(l);
  mon_reset();
  mon_val[l] = old_v;
  if (behind) mon_val[l0] = line_ref(l0);
  lwr_mon = 1;
  held_beats(l, q);
  c = cyc + 3;
  set_beat(q[0], c);
  if (behind) begin
    held_beats(l0, q0);
    for (int b = 0; b < 4; b++) set_beat(q0[b], c + 5 + b);
    f = c + 11;
  end else f = c + 9;
  for (int b = 1; b < 4; b++) set_beat(q[b], f - 3 + b);
  // Hold burst from the cycle after the first last beat; the store to L acknowledged at f + k
  foreach (sb_held[i]) begin
    if (sb_held[i] == zit) continue;
    set_ack(sb_held[i], (behind ? (c + 9) : (f + 1)) - longint'(lwr_upd_lat) + i - 1);
  end
  set_ack(zit, f + k);
  sb_held.delete();
  k_sb_hold = 0;
  mk = f + k + 2;
  // Hart 2 loads L's words, the stored doubleword every third load
  wait_op(o1, 1000);
  k_issue_pct = 60;
  for (int i = 0; i < 30; i++) begin
    dc_op x;
    x = new_op(1, LSU_LOAD, 2, ((i % 3) == 0) ? z : (l + 4 * ((i * 5) % 6)));
    ol.push_back(x);
    push(1, x);
  end
  foreach (ol[i]) wait_op(ol[i], 3000);
  if (behind) wait_op(o0, 1000);
  wait_stores(2000, "lwr stale");
  wait_cycles(20);
  lwr_mon = 0;
  written = mon_seen.exists(l);
  k_issue_pct = 100;
  // Behind a fill: L0's grant two cycles before the RAM holds it, its show cycle when the RAM
  // does (seen0). A last beat of L while the register holds L0 in hold or write (f < seen0)
  // leaves L waiting in its MSHR entry until the end of seen0; a marking in that wait drops it.
  waited = 0;
  if (behind) begin
    if (!mon_seen.exists(l0)) fail("lwr", $sformatf("k = %0d: %08h never written", k, l0));
    else waited = (f < mon_seen[l0]);
  end
  if (waited && written && (mon_seen[l] <= mon_seen[l0])) begin
    // The register holds one line: L, complete while L0 was in it, is written after L0
    fail("lwr-order", $sformatf(
         "k = %0d behind: %08h (last beat %0d) in the RAM at %0d, before %08h (in the RAM at %0d)",
         k,
         l,
         f,
         mon_seen[l],
         l0,
         mon_seen[l0]
         ));
  end else if (waited) begin
    lwr_n_waited++;
    if ((mk > f) && (mk <= mon_seen[l0])) begin
      lwr_n_wait_marked++;
      if (written)
        fail("lwr-stale", $sformatf(
             "k = %0d behind: marking %0d, %08h in its MSHR (%0d, %08h shown %0d), written %0d",
             k,
             mk,
             l,
             f,
             l0,
             mon_seen[l0],
             mon_seen[l]
             ));
    end
  end
  // Marking in or before the last beat's cycle: the line is dropped
  if ((mk <= f) && written)
    fail("lwr-stale", $sformatf(
         "k = %0d%s: marking at %0d, last beat at %0d, yet the fill's old line was written at %0d",
         k,
         bs,
         mk,
         f,
         mon_seen[l]
         ));
  // A written line was granted (loaded into the write register, two cycles before the RAM holds
  // it) no later than the marking's cycle
  if (written && (mon_seen[l] > mk + 2))
    fail("lwr-stale", $sformatf(
         "k = %0d%s: marking at %0d, yet the fill's old line was written at %0d (granted after it)",
         k,
         bs,
         mk,
         mon_seen[l]
         ));
  if (mk > f) begin
    if (written) lwr_n_merged++;
    else lwr_n_dropped++;
  end
  info($sformatf(
       "lwr stale k = %0d%s: last beat %0d%s, marking %0d: %s",
       k,
       bs,
       f,
       waited ? $sformatf(
           " (waited in its MSHR to %0d)", mon_seen[l0]
       ) : "",
       mk,
       written ? $sformatf(
           "written at %0d, store merged", mon_seen[l]
       ) : "dropped"
       ));
  // The array ends with the store's bytes: every word of L loaded (a dropped line is refilled)
  for (int i = 0; i < 8; i++) run_op(new_op(1, LSU_LOAD, 2, l + 4 * i));
  wait_cycles(10);
  if (!ram_holds(l, line_ref(l)))
    fail("lwr-stale", $sformatf(
         "k = %0d%s: the data RAM does not hold %08h with the store's bytes", k, bs, l));
  // A refill requested up to two cycles after the acknowledge may be dropped too
  extra = 0;
  if (req_acc.exists(l))
    foreach (req_acc[l][i]) if ((req_acc[l][i] >= f + k) && (req_acc[l][i] <= f + k + 2)) extra++;
  if ((fills_of(l) < (written ? 1 : 2)) || (fills_of(l) > (written ? 1 : 2) + extra))
    fail("lwr-refill", $sformatf(
         "k = %0d%s: %0d fill requests of %08h, expected %0d (%s)",
         k,
         bs,
         fills_of(
             l
         ),
         l,
         written ? 1 : 2,
         written ? "written" : "dropped"
         ));
  drain(3000, "lwr stale");
  count(behind ? "lwr stale marking behind a fill" : "lwr stale marking");
endtask

task automatic test_lwr();
  addr_t s[3];
  knobs_quiet();
  prefetch_enable = 0;
  if (N < 2) begin
    fail("lwr", "the test needs two harts");
    return;
  end
  // Lines the hold stores update: three in sets of their own, calibration in another
  for (int i = 0; i < 3; i++) s[i] = lwr_line(0, 2 * i + 1);
  lwr_calibrate(lwr_line(0, 7));
  // 1. Hit in the register
  if (Cfg.mshrs > N) begin
    fail("lwr", $sformatf("lwr hit needs a hart per MSHR: %0d MSHRs, %0d harts", Cfg.mshrs, N));
  end else begin
    for (int o = -1; o <= 2; o++) lwr_hit(o, 1 + 2 * (o + 1), s);
    if (lwr_hits_total == 0)
      fail("lwr-hit", "no load was in M between a line's last beat and its array write");
  end
  // 2. Store acknowledge and stale marking
  for (int bh = 0; bh < 2; bh++) begin
    for (int k = -4; k <= 12; k++) lwr_stale(k, bh, 9 + 2 * (bh * 17 + k + 4), s);
  end
  info($sformatf(
       "lwr stale: marking after the last beat: %0d dropped, %0d written and merged",
       lwr_n_dropped,
       lwr_n_merged
       ));
  if (lwr_n_dropped == 0) fail("lwr-stale", "no waiting line was dropped by a stale marking");
  if (lwr_n_merged == 0) fail("lwr-stale", "no written line took a store update's merge");
  info($sformatf(
       "lwr stale behind a fill: %0d runs waited in the MSHR, %0d marked meanwhile",
       lwr_n_waited,
       lwr_n_wait_marked
       ));
  if (lwr_n_wait_marked == 0)
    fail("lwr-stale", "no line waiting in its MSHR behind the register was marked stale");
  // 3. Random traffic
  lwr_random();
endtask

task automatic lwr_random();
  knobs_default();
  k_fill_ilv = 2;
  k_sb_lat_min = 1;
  k_sb_lat_max = 8;
  k_lat_min = 4;
  k_lat_max = 12;
  k_perf_ack_pct = 100;
  w_cache = 80;
  w_store = 40;
  prefetch_enable = 1;
  run_random(400, N);
  count("lwr random traffic");
endtask
