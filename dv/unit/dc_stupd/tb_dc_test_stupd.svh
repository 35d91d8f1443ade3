// tb_dc_tests test body "stupd": store updates of cached lines at one store acknowledge per cycle
// (included in tb_dc_tests). Bursts of stores to warm lines are acknowledged back to back; the
// store update must take one acknowledge per cycle (its done pulses span no more cycles than the
// acknowledges) and keep same-set order: later updates of a line (another doubleword, the same
// word by another hart, another line of the set) see the earlier ones' writes. Every word of the
// lines is loaded afterwards: each load must hit and return the reference model's data.
// Prints the measured updates per cycle of each burst.

// Monitor: acknowledges of cacheable entries (matched in the store buffer), update done pulses,
// and lookups whose captured row took an older update's doubleword (forwarding exercised).
bit          upd_on;
longint      upd_ack_first;
longint      upd_ack_last;
longint      upd_done_first;
longint      upd_done_last;
int unsigned upd_acks;
int unsigned upd_dones;
int unsigned upd_fwd;

always @(posedge clk) begin
  if (rst_n && upd_on) begin
    if (u_dut.u_sb.mem_ack_upd) begin
      if (upd_acks == 0) upd_ack_first = cyc;
      upd_ack_last = cyc;
      upd_acks++;
    end
    if (u_dut.u_stupd.done_o) begin
      if (upd_dones == 0) upd_done_first = cyc;
      upd_done_last = cyc;
      upd_dones++;
    end
    if (u_dut.u_stupd.m_valid_q && u_dut.u_stupd.m_hit_i
        && (u_dut.u_stupd.m_row != u_dut.u_stupd.m_row_i)) begin
      upd_fwd++;
    end
  end
end

// One burst: the stores are pushed at once; every store-buffer write they make (stores of a
// hart to one doubleword merge) must update its line. Returns updates per cycle.
task automatic stupd_burst(string label, dc_op ops[$], int unsigned sb_lat, output real upc);
  longint ack_span;
  longint done_span;
  int unsigned writes;
  k_sb_lat_min = sb_lat;
  k_sb_lat_max = sb_lat;
  upd_acks = 0;
  upd_dones = 0;
  writes = sb_reqs;
  upd_on = 1;
  foreach (ops[i]) push(ops[i].hart - 1, ops[i]);
  foreach (ops[i]) wait_op(ops[i], 2000);
  wait_stores(2000, label);
  wait_cycles(10);
  upd_on = 0;
  writes = sb_reqs - writes;
  upc = 0.0;
  if ((upd_acks != writes) || (upd_dones != writes) || (writes < 2)) begin
    fail("stupd", $sformatf(
         "%s: %0d writes, %0d cacheable acknowledges, %0d updates",
         label,
         writes,
         upd_acks,
         upd_dones
         ));
    return;
  end
  ack_span = upd_ack_last - upd_ack_first + 1;
  done_span = upd_done_last - upd_done_first + 1;
  upc = real'(upd_dones) / real'(done_span);
  $display("STUPD %s: %0d updates, acknowledges over %0d cycles, updates over %0d cycles", label,
           upd_dones, ack_span, done_span);
  $display("STUPD %s: %0.2f updates/cycle", label, upc);
  // The updates keep up with the acknowledges: no update waits behind an earlier one.
  if (done_span > ack_span) begin
    fail("stupd", $sformatf(
         "%s: updates over %0d cycles for acknowledges over %0d cycles", label, done_span, ack_span
         ));
  end
endtask

// Every word of line l returns the reference model's data (checked by the bench) and, for a
// cached line, hits.
task automatic stupd_check_line(addr_t l, bit cached, string what);
  dc_op o;
  for (int w = 0; w < 8; w++) begin
    o = new_op(0, LSU_LOAD, 2, l + 4 * w);
    run_op(o);
    if (cached) expect_status(o, LSU_DONE, what);
  end
endtask

task automatic test_stupd();
  localparam addr_t Base = CacheBase + 32'h000C_0000;
  addr_t l[4];
  dc_op ops[$];
  real upc;
  knobs_quiet();
  prefetch_enable = 0;
  // Lines: l[0] and l[2] in one set (both ways; with one way l[2] is not cached and its updates
  // miss), l[1] and l[3] in two other sets.
  l[0] = Base;
  l[1] = Base + 32'h20;
  l[2] = Base + WaySpan;
  l[3] = Base + 32'h40;
  if (Cfg.dc_ways > 1) warm_line(l[2]);
  warm_line(l[0]);
  warm_line(l[1]);
  warm_line(l[3]);
  upd_fwd = 0;
  // Burst 1: one hart, the eight doublewords of two lines, acknowledged back to back.
  ops.delete();
  for (int i = 0; i < 8; i++) begin
    ops.push_back(new_op(0, LSU_STORE, 2, l[i/4] + 8 * (i % 4) + 4 * (i % 2), 32'h1100_0000 + 32'(i)
                  ));
  end
  stupd_burst("distinct doublewords", ops, 4, upc);
  stupd_check_line(l[0], 1, "line 0 after burst 1");
  stupd_check_line(l[1], 1, "line 1 after burst 1");
  count("stupd distinct");
  // Burst 2: the same word stored by every hart (each store waits for the previous one's
  // acknowledge), then one byte of the other word of that doubleword per hart, at the shortest
  // acknowledge latency: each update reads its row before the previous one's write.
  ops.delete();
  for (int h = 0; h < N; h++) begin
    ops.push_back(new_op(h, LSU_STORE, 2, l[3] + 8, 32'h2200_0000 + 32'(h * 32'h0101)));
  end
  for (int h = 0; h < N; h++) begin
    ops.push_back(new_op(h, LSU_STORE, 0, l[3] + 12 + h, 32'h0000_0050 + 32'(h)));
  end
  stupd_burst("same word", ops, 1, upc);
  stupd_check_line(l[3], 1, "line 3 after burst 2");
  count("stupd same word");
  // Burst 3: both lines of one set, interleaved, by two harts, one doubleword each store.
  ops.delete();
  for (int i = 0; i < 8; i++) begin
    ops.push_back(
        new_op(
        i % 2, LSU_STORE, 1, ((i % 2) ? l[2] : l[0]) + 8 * (i / 2) + 2, 32'h0000_3300 + 32'(i)));
  end
  stupd_burst("one set, two lines", ops, 2, upc);
  stupd_check_line(l[0], 1, "line 0 after burst 3");
  stupd_check_line(l[2], Cfg.dc_ways > 1, "line 2 after burst 3");
  count("stupd same set");
  info($sformatf("store update: %0d lookups took an older update's doubleword", upd_fwd));
  if (upd_fwd == 0) fail("stupd", "no update read its row before an older update's write");
endtask
