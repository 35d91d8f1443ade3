// idscp_cmp_knobs: traffic knobs of the compute-core testbench: ready probabilities of the TCM,
// memory and register-bus responders, memory-port latency range and beat gaps.
class idscp_cmp_knobs;
  int unsigned tcm_ready_pct = 80;  // TCM grant probability per cycle with a request
  int unsigned mem_ready_pct = 70;  // memory-port request acceptance probability
  int unsigned mem_lat_min = 1;  // memory response latency after acceptance, cycles
  int unsigned mem_lat_max = 30;
  int unsigned beat_gap_pct = 20;  // probability of an idle cycle between refill beats
  int unsigned rb_ready_pct = 70;
  int unsigned rb_lat_max = 6;

  // No back-pressure and a fixed memory latency (performance measurements).
  function void set_fast(int unsigned mem_latency);
    tcm_ready_pct = 100;
    mem_ready_pct = 100;
    mem_lat_min = mem_latency;
    mem_lat_max = mem_latency;
    beat_gap_pct = 0;
    rb_ready_pct = 100;
    rb_lat_max = 1;
  endfunction
endclass
