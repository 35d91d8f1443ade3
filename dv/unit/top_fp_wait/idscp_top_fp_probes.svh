// idscp_top_fp_probes: probes of the fast-page tests top_fp_wait and top_ctq_deadlock
// (idscp_top_fp_wait_test, idscp_top_ctq_deadlock_test). Included in the module tb_top_tests
// (through idscp_top_tests.svh), whose harness instance is u_tb. They watch the fast-page bus
// between the compute core and the context queue (fp_req_*, fp_rsp_* of idscp_top): for every
// request, the cycle it is first presented, the cycle it is accepted and the cycle of its
// response, matched per hart by the response's hart field (each hart's responses in its request
// order). Per hart they keep the worst acceptance wait and response latency of the requests that
// are not pops, the longest pop, and the number of requests accepted while another hart's pop
// had been outstanding for more than the response latency (a waiting pop). They only watch, and
// only while one of the two tests runs (fp_test is set by make_test()). Cycles count clk_core
// edges after the reset release.

localparam idscp_cfg_pkg::cfg_t FpCfg = `IDSCP_TB_CFG;
// fp_test.h: configurations, entry, seeds.
localparam bit FpBringup = FpCfg.num_cmp_harts == 2;
localparam int unsigned FpLastHart = FpBringup ? 2 : 4;
localparam int unsigned FpEntries = FpBringup ? 4 : 16;
localparam int unsigned FpHarts = ((1 << FpLastHart) - 1) << 1;
localparam word_t FpCmpEntry = FpBringup ? CmpEntryExt : CmpEntryTcm;
localparam word_t FpWordStep = 32'h0101_0101;
// The CTQ chapter's figures: a fast-page request accepted in cycle t that does not wait is
// answered in t + 1; a pop waiting on an empty view never delays another hart's request, which
// is accepted in the cycle it is presented, or one cycle later when a ready waiting pop was
// passed over in the cycle before (the passed-over rule).
localparam longint unsigned FpRspLatency = 1;
localparam longint unsigned FpAcceptWait = 1;

typedef struct {
  longint unsigned presented;
  longint unsigned accepted;
  bit pop;
} fp_acc_t;

idscp_top_sys_test fp_test = null;
longint unsigned fp_cycle = 0;
fp_acc_t fp_out[MaxHarts][$];
bit fp_presenting = 1'b0;
longint unsigned fp_present_cycle = 0;
int unsigned fp_n_req[MaxHarts];
int unsigned fp_n_pops[MaxHarts];
int unsigned fp_n_late[MaxHarts];  // requests that are not pops, beyond the figures
int unsigned fp_n_behind[MaxHarts];  // accepted while another hart's pop waited
longint unsigned fp_max_wait[MaxHarts];  // acceptance wait, requests that are not pops
longint unsigned fp_max_lat[MaxHarts];  // response latency, requests that are not pops
longint unsigned fp_max_pop[MaxHarts];  // longest pop, acceptance to response
int unsigned fp_n_orphan = 0;  // responses without a request of their hart
string fp_first_late = "";

// The hart a response belongs to.
function automatic int unsigned fp_rsp_hart();
  return int'(u_tb.u_dut.u_periph.u_ctq.fp_rsp_o.hart);
endfunction

// True when a hart other than h has a pop outstanding for more than the response latency.
function automatic bit fp_other_waiting(int unsigned h);
  for (int unsigned g = 1; g < MaxHarts; g++) begin
    if (g == h) continue;
    foreach (fp_out[g][i]) begin
      if (fp_out[g][i].pop && fp_cycle - fp_out[g][i].accepted > FpRspLatency) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// A response of the cycle: matched with the oldest outstanding request of its hart.
function automatic void fp_on_rsp(int unsigned h);
  fp_acc_t a;
  longint unsigned lat;
  longint unsigned wait_c;
  if (h >= MaxHarts || fp_out[h].size() == 0) begin
    fp_n_orphan++;
    return;
  end
  a = fp_out[h].pop_front();
  lat = fp_cycle - a.accepted;
  wait_c = a.accepted - a.presented;
  if (a.pop) begin
    if (lat > fp_max_pop[h]) fp_max_pop[h] = lat;
    return;
  end
  if (lat > fp_max_lat[h]) fp_max_lat[h] = lat;
  if (wait_c > fp_max_wait[h]) fp_max_wait[h] = wait_c;
  if (lat != FpRspLatency || wait_c > FpAcceptWait) begin
    if (fp_first_late == "")
      fp_first_late = $sformatf(
          "hart %0d request presented at %0d, accepted at %0d, answered at %0d",
          h,
          a.presented,
          a.accepted,
          fp_cycle
      );
    fp_n_late[h]++;
  end
endfunction

// A request on the bus in the cycle (accepted or held).
function automatic void fp_on_req(int unsigned h, bit accepted, bit pop);
  fp_acc_t a;
  if (!fp_presenting) begin
    fp_presenting = 1'b1;
    fp_present_cycle = fp_cycle;
  end
  if (!accepted) return;
  a.presented = fp_present_cycle;
  a.accepted = fp_cycle;
  a.pop = pop;
  fp_presenting = 1'b0;
  if (h >= MaxHarts) return;
  if (!pop && fp_other_waiting(h)) fp_n_behind[h]++;
  fp_n_req[h]++;
  if (pop) fp_n_pops[h]++;
  fp_out[h].push_back(a);
endfunction

always @(posedge u_tb.clk_core) begin
  if (fp_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      fp_cycle = 0;
      fp_presenting = 1'b0;
      foreach (fp_out[h]) fp_out[h].delete();
    end else begin
      fp_cycle++;
      // The response of this cycle first (a request accepted in this cycle is answered later).
      if (u_tb.u_dut.u_periph.u_ctq.fp_rsp_valid_o) fp_on_rsp(fp_rsp_hart());
      if (u_tb.u_dut.u_periph.u_ctq.fp_req_valid_i)
        fp_on_req(int'(u_tb.u_dut.u_periph.u_ctq.fp_req_i.hart),
                  u_tb.u_dut.u_periph.u_ctq.fp_req_ready_o,
                  !u_tb.u_dut.u_periph.u_ctq.fp_req_i.write &&
            u_tb.u_dut.u_periph.u_ctq.fp_req_i.addr[10:2] == idscp_regmap_pkg::FP_CTQ_POP[10:2]
        );
    end
  end
end

initial begin
  for (int unsigned h = 0; h < MaxHarts; h++) begin
    fp_n_req[h] = 0;
    fp_n_pops[h] = 0;
    fp_n_late[h] = 0;
    fp_n_behind[h] = 0;
    fp_max_wait[h] = 0;
    fp_max_lat[h] = 0;
    fp_max_pop[h] = 0;
  end
end

// End-of-test checks of both tests: every request answered, none beyond the figures, hart 1's
// longest pop at least min_wait cycles, and at least min_behind requests of each hart 2..N
// accepted while another hart's pop waited.
function automatic void fp_probe_check(idscp_top_sys_test t, longint unsigned min_wait,
                                       int unsigned min_behind);
  void'(idscp_report::check(
      fp_n_orphan == 0,
      t.name,
      $sformatf(
          "%0d fast-page responses without a request of their hart", fp_n_orphan)
  ));
  for (int unsigned h = 1; h <= FpLastHart; h++) begin
    t.print_figure($sformatf(
                   {
                     "hart %0d fast-page requests %0d (pops %0d), worst acceptance wait / ",
                     "latency %0d / %0d, behind a waiting pop %0d, longest pop"
                   },
                   h,
                   fp_n_req[h],
                   fp_n_pops[h],
                   fp_max_wait[h],
                   fp_max_lat[h],
                   fp_n_behind[h]
                   ), fp_max_pop[h], "cycles");
    void'(idscp_report::check(
        fp_out[h].size() == 0,
        t.name,
        $sformatf(
            "hart %0d: %0d fast-page requests never answered", h, fp_out[h].size())
    ));
    void'(idscp_report::check(
        fp_n_late[h] == 0,
        t.name,
        $sformatf(
            {
              "hart %0d: %0d fast-page requests not accepted at once or not ",
              "answered in the next cycle (first: %s)"
            },
            h,
            fp_n_late[h],
            fp_first_late)
    ));
    if (h >= 2) begin
      void'(idscp_report::check(
          fp_n_behind[h] >= min_behind,
          t.name,
          $sformatf(
              "hart %0d: %0d requests behind a waiting pop, expected at least %0d",
              h,
              fp_n_behind[h],
              min_behind)
      ));
    end
  end
  void'(idscp_report::check(
      fp_max_pop[1] >= min_wait,
      t.name,
      $sformatf(
          "hart 1's longest pop %0d cycles, expected a wait of at least %0d",
          fp_max_pop[1],
          min_wait)
  ));
endfunction
