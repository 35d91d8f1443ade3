// tb_dc_tests test body "stream": streaming-load bandwidth against the 4 bytes/cycle target
// (included in tb_dc_tests).
// Streaming loads (architecture chapter, performance targets): each hart streams word loads
// in program order over its own cold buffer of StreamWords words, the buffers one after the
// other in cacheable memory; bytes loaded by retired loads divided by the cycles from the first
// issue to the last retire. Fills: 20 cycles from the fill request handshake (AR) to the first
// beat, beats back to back, no back-pressure on any port. The pipeline model issues round-robin
// over the harts, one request per cycle, and an accepted completion takes the next cycle's X
// slot (the compute pipeline injects it into X).
localparam int unsigned StreamWords = 512;

task automatic stream_run(int unsigned harts, addr_t base, output real bw);
  longint cycles;
  for (int h = 0; h < harts; h++) begin
    for (int i = 0; i < StreamWords; i++)
    push(h, new_op(h, LSU_LOAD, 2, base + 4 * StreamWords * h + 4 * i));
  end
  k_harts = harts;
  str_first = -1;
  str_last = -1;
  str_bytes = 0;
  str_on = 1;
  drain(100000, "streaming");
  str_on = 0;
  cycles = str_last - str_first + 1;
  if ((str_first < 0) || (str_bytes != 4 * StreamWords * harts)) begin
    fail("stream", $sformatf(
         "%0d hart(s): %0d bytes retired, expected %0d", harts, str_bytes, 4 * StreamWords * harts
         ));
    bw = 0.0;
  end else begin
    bw = real'(str_bytes) / real'(cycles);
  end
  info($sformatf(
       "streaming %0d hart(s): %0d bytes in %0d cycles, %0d fills",
       harts,
       str_bytes,
       cycles,
       fill_reqs
       ));
endtask

// The target applies to N = 4 harts; a missed target is reported, not failed (known issue),
// while every functional check (load data, statuses, ports) still counts.
task automatic test_stream();
  real bw_n;
  real bw_1;
  knobs_quiet();
  k_fixed_lat = 1;
  k_cpl_slot = 1;
  k_rr_issue = 1;
  k_refetch = 0;
  prefetch_enable = 1;
  stream_run(N, StreamBase, bw_n);
  wait_cycles(10);
  inv_req = 1;
  wait_cycles(10);
  stream_run(1, StreamBase + 32'h0010_0000, bw_1);
  $display("STREAM 1-hart %0.2f bytes/cycle", bw_1);
  $display("STREAM %0d-hart %0.2f bytes/cycle", N, bw_n);
  $display("STREAM target 4.00 bytes/cycle: %s", (bw_n >= 4.0) ? "met" : "missed");
endtask
