// idscp_top_rtm_atomic_test: atomics and non-deterministic CSR reads of a pair go through the
// load value queue (recovery unit chapter, Division of work: the trailing hart performs no data
// access and takes the leading hart's load values, atomic and SC results and non-deterministic
// CSR reads). Pair (1,2) in the mode runs rtm_work_amo as thread 1 (rtm_work_p1 with RTM_ATOMIC:
// in each of its eight passes an AMOADD.W, an LR.W/SC.W increment, an SC.W without a reservation
// and an AMOSWAP.W on the thread's words in the DTCM, then reads of mcycle, mcycleh and
// minstret), beside harts 3 and 4 alone on the same program as threads 3 and 4.
// Checks (base test): both harts of the pair against Spike's log of thread 1 and against each
// other record by record (so the trailing hart's AMO old values, LR values, SC results of 0 and
// 1 and CSR values are the leading hart's), the leading hart and harts 3 and 4 against the
// reference model, the results, stores once over AXI, no mismatch event and no rollback,
// RTM_STATUS at rest. Besides: each thread's atomic words in the DTCM after the run, as the
// program's specification gives them for atomics performed once each (word 0 = 8 AMOADDs of 1,
// word 1 = 8 LR/SC increments of 2, word 2 untouched by the failing SCs, word 3 the last
// AMOSWAP's value), and at least 8 records of each kind (AMO, LR, successful SC, failed SC,
// non-deterministic CSR read) of the trailing hart kept.
// Faults it catches: an atomic of the pair performed twice or by the trailing hart (the words in
// the DTCM), a trailing hart that takes an AMO, LR or SC result or a counter value of its own
// (records compared, or a mismatch and a rollback), an SC result of the trailing hart that is not
// the leading hart's (records compared).
class idscp_top_rtm_atomic_test extends idscp_top_rtm_test;

  localparam word_t RtmAmoBase = 32'h0010_3000;  // rtm_test.h RTM_AMO(t): + 16 * (t - 1)
  localparam word_t RtmAmoKeep = 32'h5C5C_0FFE;
  localparam int unsigned KindMin = 8;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cmp_prog = "rtm_work_amo";
  endfunction

  // Records of kind k among the kept records of hart h: 0 AMO, 1 LR, 2 SC that succeeded, 3 SC
  // that failed, 4 read of a non-deterministic CSR.
  function int unsigned kind_records(int unsigned h, int k);
    int unsigned n = 0;
    foreach (rtm_sb.kept[h][i]) begin
      idscp_pkg::retire_t r = rtm_sb.kept[h][i].r;
      bit a = !r.trap && r.insn[6:0] == 7'h2F && r.insn[14:12] == 3'b010;
      logic [4:0] f = r.insn[31:27];
      case (k)
        0: n += a && f != 5'b00010 && f != 5'b00011;
        1: n += a && f == 5'b00010;
        2: n += a && f == 5'b00011 && r.rd_we && r.rd_wdata == 0;
        3: n += a && f == 5'b00011 && r.rd_we && r.rd_wdata == 1;
        default: n += !r.trap && idscp_top_rtm_sb::nondet_csr(r.insn);
      endcase
    end
    return n;
  endfunction

  virtual task check_end();
    string kinds[5] = '{"AMO", "LR", "successful SC", "failed SC", "non-deterministic CSR read"};
    for (int unsigned t = 1; t < MaxHarts; t++) begin
      word_t w[4];
      word_t e[4];
      bit ok = 1'b1;
      if (!is_thread(t)) continue;
      e[0] = word_t'(passes);
      e[1] = 2 * word_t'(passes);
      e[2] = RtmAmoKeep;
      e[3] = word_t'(passes) - 1;
      for (int k = 0; k < 4; k++) begin
        read_word(RtmAmoBase + 16 * (t - 1) + 4 * k, w[k]);
        if (w[k] != e[k]) ok = 1'b0;
      end
      void'(idscp_report::check(
          ok,
          name,
          $sformatf(
              "thread %0d atomic words 0x%08h 0x%08h 0x%08h 0x%08h, expected 0x%08h 0x%08h %s",
              t,
              w[0],
              w[1],
              w[2],
              w[3],
              e[0],
              e[1],
              $sformatf(
                  "0x%08h 0x%08h", e[2], e[3]
              ))
      ));
    end
    for (int k = 0; k < 5; k++) begin
      int unsigned n = kind_records(2, k);
      $display("pair (1,2): %0d %s records of the trailing hart kept", n, kinds[k]);
      void'(idscp_report::check(
          n >= KindMin,
          name,
          $sformatf(
              "pair (1,2): %0d %s records of the trailing hart, expected at least %0d",
              n,
              kinds[k],
              KindMin)
      ));
    end
    void'(idscp_report::check(
        rollbacks_of(1) + rollbacks_of(2) == 0, name, "rollback records in a run without a mismatch"
    ));
  endtask

endclass
