// idscp_top_intc_thresh_test: priorities and the threshold of a compute hart's target of the
// interrupt controller at the top level (server-main and bring-up; firmware intc_thresh_cc,
// compute program intc_thresh_cmp on hart 1, target 1; steps in dv/tests/cases/intc_thresh.c).
// Four edge-triggered sources: A = 3 (priority 2), B = 4 (4), C = 6 (6), D = 9 (4). The hart asks
// for edges through its request word; this class drives the requested inputs together (set half
// a cycle before a rising edge, held for two cycles). The hart checks its mip.MEIP, PENDING and
// every claim result; this class checks, from the log of idscp_top_intc_thresh_probes.svh, with
// the expected values of doc/units/intc.rst:
// * no meip_o rise while only sources at or below the threshold are pending (step 1; Delivery
//   and claim: PRIO[s] > T_THRESHOLD[t]), and the number of rises of every other step;
// * the sequence of valid claims C, B, A, D, C, B, D, A (highest priority first, the lowest index
//   on a tie; a threshold change delivers only the sources above it), every claim answered three
//   cycles after it is accepted (Delivery and claim), at least the six claims with valid clear
//   of the program;
// * latencies (Latencies): an input change stable before the edge that ends cycle c raises
//   meip_o in c + 6; a T_THRESHOLD write accepted in cycle c changes meip_o from c + 3 (rise and
//   fall); a valid claim accepted in cycle c that leaves no candidate drops meip_o from c + 5;
// * the hart's verdict and result word, and the retire streams against the reference model
//   (idscp_top_sys_sb applies the interrupts the design takes).
// The latencies are printed ("INTC threshold latency"); the log is printed after a failure or with
// +dump_th_log.
class idscp_top_intc_thresh_test extends idscp_top_sys_test;

  localparam int unsigned NumValidClaims = 8;
  localparam int unsigned MinZeroClaims = 6;
  localparam int unsigned NumRaises = 8;
  localparam int unsigned PulseCycles = 2;
  localparam logic [15:0] SrcFieldMask = 16'hFFFF;
  // doc/units/intc.rst, Latencies and Delivery and claim (cycles).
  localparam longint unsigned LatInputToMeip = 6;
  localparam longint unsigned LatWriteToMeip = 3;
  localparam longint unsigned LatClaimToMeip = 5;
  localparam longint unsigned LatClaimResponse = 3;

  int unsigned want_claims[NumValidClaims];
  int unsigned requests = 0;
  longint unsigned lat_min[string];
  longint unsigned lat_max[string];
  int unsigned lat_n[string];

  function new(string name, idscp_top_env env);
    super.new(name, env);
    want_claims = '{
        IntcThSrcC,
        IntcThSrcB,
        IntcThSrcA,
        IntcThSrcD,
        IntcThSrcC,
        IntcThSrcB,
        IntcThSrcD,
        IntcThSrcA
    };
  endfunction

  virtual function void configure();
    cc_prog = "intc_thresh_cc";
    cmp_prog = "intc_thresh_cmp";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h1 << IntcThHart;
    max_cycles = 600000;
  endfunction

  // Edges on the sources of each request of hart 1, in request order.
  task drive_requests();
    forever begin
      word_t r;
      logic [15:0] mask;
      while (intc_th_req_q.size() == 0) env.wait_cycles(1);
      r = intc_th_req_q.pop_front();
      mask = r[15:0] & SrcFieldMask;
      void'(idscp_report::check(
          (mask & ~IntcThSrcMask) == '0 && mask != '0,
          name,
          $sformatf(
              "request 0x%08h names sources outside the test's", r)
      ));
      requests++;
      @(negedge env.sys.clk_core);
      for (int unsigned s = 0; s < 16; s++) if (mask[s]) env.irq.set_level(s, 1'b1);
      repeat (PulseCycles) @(negedge env.sys.clk_core);
      for (int unsigned s = 0; s < 16; s++) if (mask[s]) env.irq.set_level(s, 1'b0);
    end
  endtask

  function void note_lat(string what, longint unsigned got, longint unsigned want, int i);
    if (!lat_n.exists(what)) begin
      lat_n[what]   = 0;
      lat_min[what] = got;
      lat_max[what] = got;
    end
    lat_n[what]++;
    if (got < lat_min[what]) lat_min[what] = got;
    if (got > lat_max[what]) lat_max[what] = got;
    void'(idscp_report::check(
        got == want,
        name,
        $sformatf(
            "%s: %0d cycles at cycle %0d (step 0x%0h), chapter: %0d",
            what,
            got,
            intc_th_log[i].cycle,
            intc_th_log[i].step,
            want)
    ));
  endfunction

  static function bit valid_claim(intc_th_entry_t e);
    return e.kind == INTC_TH_CLAIM && e.value[31];
  endfunction

  // Index of the last entry before entry i (earlier cycle) that can change meip_o in the
  // direction of entry i: input rises, threshold writes and completes for a rise; threshold
  // writes and valid claims for a fall. -1: none.
  function int cause_of(int i);
    for (int j = i - 1; j >= 0; j--) begin
      intc_th_entry_t e = intc_th_log[j];
      if (e.cycle >= intc_th_log[i].cycle) continue;
      if (e.kind == INTC_TH_THRESH_WR) return j;
      if (intc_th_log[i].kind == INTC_TH_MEIP_RISE &&
          (e.kind == INTC_TH_RAISE || e.kind == INTC_TH_COMPLETE))
        return j;
      if (intc_th_log[i].kind == INTC_TH_MEIP_FALL && valid_claim(e)) return j;
    end
    return -1;
  endfunction

  function int unsigned step_count(intc_th_kind_e kind, word_t step);
    int unsigned n = 0;
    foreach (intc_th_log[i]) if (intc_th_log[i].kind == kind && intc_th_log[i].step == step) n++;
    return n;
  endfunction

  function void check_log();
    int unsigned claims[$];
    int unsigned zero_claims = 0;
    int unsigned raises = 0;
    word_t steps[5] = '{
        IntcThStepMasked,
        IntcThStepInput,
        IntcThStepLower,
        IntcThStepRaise,
        IntcThStepOrder
    };
    int unsigned rises[5] = '{0, 1, 2, 2, 2};
    foreach (intc_th_log[i]) begin
      intc_th_entry_t e = intc_th_log[i];
      int c;
      case (e.kind)
        INTC_TH_RAISE: raises++;
        INTC_TH_CLAIM: begin
          if (e.value[31]) claims.push_back(e.value[5:0]);
          else zero_claims++;
          void'(idscp_report::check(
              e.value[31] || e.value == '0,
              name,
              $sformatf(
                  "claim at cycle %0d answered 0x%08h (valid clear must read 0)", e.cycle, e.value)
          ));
          if (e.rsp_cycle == 0) idscp_report::error(name, "claim without a response");
          else note_lat("claim to its response", e.rsp_cycle - e.cycle, LatClaimResponse, i);
        end
        INTC_TH_MEIP_RISE, INTC_TH_MEIP_FALL: begin
          c = cause_of(i);
          if (c < 0) begin
            idscp_report::error(name, $sformatf("meip_o edge at cycle %0d without a cause", e.cycle
                                ));
          end else begin
            case (intc_th_log[c].kind)
              INTC_TH_RAISE:
              note_lat("input to meip_o", e.cycle - intc_th_log[c].cycle, LatInputToMeip, i);
              INTC_TH_THRESH_WR:
              note_lat("T_THRESHOLD write to meip_o", e.cycle - intc_th_log[c].cycle,
                       LatWriteToMeip, i);
              INTC_TH_CLAIM:
              note_lat("claim to meip_o", e.cycle - intc_th_log[c].cycle, LatClaimToMeip, i);
              default:
              idscp_report::error(
                  name, $sformatf(
                  "meip_o rose at cycle %0d after a complete (no source was left)", e.cycle));
            endcase
          end
        end
        default: ;
      endcase
    end
    foreach (steps[k]) begin
      int unsigned n = step_count(INTC_TH_MEIP_RISE, steps[k]);
      void'(idscp_report::check(
          n == rises[k],
          name,
          $sformatf(
              "step 0x%0h: meip_o rose %0d times, expected %0d", steps[k], n, rises[k])
      ));
    end
    void'(idscp_report::check(
        claims.size() == NumValidClaims,
        name,
        $sformatf(
            "%0d valid claims, expected %0d", claims.size(), NumValidClaims)
    ));
    foreach (want_claims[k]) begin
      void'(idscp_report::check(
          k < claims.size() && claims[k] == want_claims[k],
          name,
          $sformatf(
              "valid claim %0d: source %0d, expected %0d",
              k,
              (k < claims.size()) ? claims[k] : -1,
              want_claims[k])
      ));
    end
    void'(idscp_report::check(
        zero_claims >= MinZeroClaims,
        name,
        $sformatf(
            "%0d claims with valid clear, expected at least %0d", zero_claims, MinZeroClaims)
    ));
    void'(idscp_report::check(
        raises == NumRaises && requests == 4,
        name,
        $sformatf(
            "%0d input rises for %0d requests, expected %0d for 4", raises, requests, NumRaises)
    ));
    $display("INTC threshold: %0d claims with valid clear (spurious ones included)", zero_claims);
  endfunction

  // The log, for reading a failure.
  function void dump_log();
    foreach (intc_th_log[i])
    $display(
        "intc_th log %0d: cycle %0d step 0x%0h %s value 0x%08h response cycle %0d",
        i,
        intc_th_log[i].cycle,
        intc_th_log[i].step,
        intc_th_log[i].kind.name(),
        intc_th_log[i].value,
        intc_th_log[i].rsp_cycle
    );
  endfunction

  function void print_latencies();
    foreach (lat_n[what])
    $display(
        "INTC threshold latency, %s: %0d..%0d cycles over %0d measurements (%s)",
        what,
        lat_min[what],
        lat_max[what],
        lat_n[what],
        make_cmd
    );
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    fork
      drive_requests();
    join_none
    wait_verdicts(all_in);
    check_results();
    void'(idscp_report::check(
        intc_th_step == IntcThStepEnd,
        name,
        $sformatf(
            "hart %0d stopped at step 0x%0h", IntcThHart, intc_th_step)
    ));
    check_log();
    if (idscp_report::failed() || $test$plusargs("dump_th_log")) dump_log();
    print_latencies();
  endtask

endclass
