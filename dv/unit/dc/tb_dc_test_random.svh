// tb_dc_tests test body "random": multi-hart random traffic with error injection (included in
// tb_dc_tests).
task automatic test_random();
  k_inject = 1;
  run_random(300, 1);
  prefetch_enable = 0;
  run_random(250, N);
  prefetch_enable = 1;
  if (N >= 2) run_random(250, 2);
  if (N >= 3) run_random(250, 3);
  k_perf_ack_pct = 90;
  run_random(400, N);
endtask
