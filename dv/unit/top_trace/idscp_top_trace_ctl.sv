// idscp_top_trace_ctl: the instruction trace side of a top-level test (server-main), used by
// the trace tests through their run hooks. start_run() programs the trace unit through the trace
// window of the APB debug port before the boot release: TR_CTRL.clear, TR_FILTER and the
// address range from the filter, then TR_CTRL with enable, mode, sink, timestamps, resync period
// and hart enables. A trace interval (window) ends when the sink holds window_words words
// (polled every PollCycles cycles) or when the run has finished (finish_run()); then the
// trace is disabled (TR_CTRL.enable = 0), TR_STATUS.busy awaited, TR_STATUS and TR_WPTR read,
// the words read from the oldest (TR_RPTR, TR_RDATA_LO/HI; or the system-memory buffer from the
// AXI memory agent's memory), the frames parsed (idscp_trace_parser), the timestamp flags and
// their order checked, each hart's packets decoded with its program image
// (idscp_trace_decoder) and each hart's reconstruction compared with its retire records of the
// interval (idscp_trace_checker: mismatches; with a complete trace, every qualified record
// traced and no other). With more_windows the trace is cleared and enabled again for the next
// interval. With poll clear there is no polling thread: the test ends its windows itself
// (close_window(), open_window()) where it makes no APB access of its own. Every check counts
// into the totals that final_checks() reports; a hart without a traced instruction (of the
// started harts and hart 0, or of expect_harts), or without a trap or interrupt that
// expect_traps or expect_irqs asks for, fails.
class idscp_top_trace_ctl;

  // Trace window of the debug port (trace chapter, Registers).
  localparam logic [11:0] TrCtrl = 12'h080;
  localparam logic [11:0] TrFilter = 12'h084;
  localparam logic [11:0] TrAddrLo = 12'h088;
  localparam logic [11:0] TrAddrHi = 12'h08C;
  localparam logic [11:0] TrStatus = 12'h090;
  localparam logic [11:0] TrWptr = 12'h094;
  localparam logic [11:0] TrRptr = 12'h098;
  localparam logic [11:0] TrRdataLo = 12'h09C;
  localparam logic [11:0] TrRdataHi = 12'h0A0;
  localparam logic [11:0] TrCfg = 12'h0A4;
  localparam logic [11:0] TrAxiBase = 12'h0A8;
  localparam logic [11:0] TrAxiSize = 12'h0AC;
  localparam logic [11:0] TrAxiWptr = 12'h0B0;
  localparam logic [11:0] TrWindowLo = 12'h080;
  localparam logic [11:0] TrWindowHi = 12'h0FC;
  // TR_CTRL fields.
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlStop = 1;
  localparam int unsigned CtrlFullAddr = 2;
  localparam int unsigned CtrlTsLsb = 3;
  localparam int unsigned CtrlSink = 5;
  localparam int unsigned CtrlTrig = 6;
  localparam int unsigned CtrlResyncLsb = 8;
  localparam int unsigned CtrlHartEnLsb = 16;
  localparam int unsigned CtrlClear = 31;
  // TR_STATUS fields.
  localparam int unsigned StBusy = 0;
  localparam int unsigned StWrapped = 1;
  localparam int unsigned StFull = 2;
  localparam int unsigned StAxiErr = 3;
  localparam int unsigned StLostLsb = 8;
  localparam int unsigned StDropsLsb = 16;
  // Timestamp modes (TR_CTRL.ts).
  localparam int unsigned TsNone = 0;
  localparam int unsigned TsFormat3 = 1;
  localparam int unsigned TsAll = 2;
  localparam int unsigned PollCycles = 200;
  localparam int unsigned BusyPolls = 64;
  localparam int unsigned StableReads = 4;
  localparam int unsigned PollGap = 50;
  localparam int unsigned BusyTimeoutPolls = 2000;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned BusyRereads = 32;

  // Knobs of the trace.
  bit full_addr = 1'b0;
  int unsigned ts_mode = TsNone;
  int unsigned resync = 0;
  bit stop_mode = 1'b1;
  bit axi_sink = 1'b0;
  bit trig = 1'b0;  // TR_CTRL.trig: trace windows of the triggers' trace actions
  // With trig: per hart, the triggers of trace start and trace stop as the test programs them
  // (compare address, mask, and the kinds: bit 0 execute, bit 1 load, bit 2 store; by default
  // execute with mask 0), for the qualification of the coverage check; a hart without them is
  // never traced.
  bit trig_set[MaxHarts];
  word_t trig_start[MaxHarts];
  word_t trig_stop[MaxHarts];
  bit [2:0] trig_start_kind[MaxHarts] = '{default: 3'b001};
  bit [2:0] trig_stop_kind[MaxHarts] = '{default: 3'b001};
  word_t trig_start_mask[MaxHarts] = '{default: '0};
  word_t trig_stop_mask[MaxHarts] = '{default: '0};
  word_t axi_base = 32'h8800_0000;
  int unsigned axi_size = 64 * 1024;
  int unsigned window_words = 768;
  bit more_windows = 1'b1;
  // 0: no polling thread; the test closes its windows itself (close_window(), then
  // open_window()) at points where it makes no APB access of its own.
  bit poll = 1'b1;
  bit expect_complete = 1'b1;  // no drops, the sink never stopped: the trace is complete
  // After the trace is disabled and TR_STATUS.busy has cleared, busy stays clear while the harts
  // run on (nothing is held, written or outstanding): BusyRereads more reads of TR_STATUS.
  bit check_busy_idle = 1'b0;
  bit trace_on = 1'b1;  // 0: the run is not traced at all
  int unsigned expect_harts = 0;  // bit h: hart h has traced instructions (0: every started)
  int unsigned expect_traps = 0;  // bit h: hart h has traced exceptions
  int unsigned expect_irqs = 0;  // bit h: hart h has traced interrupts
  idscp_trace_filter filter;

  idscp_trace_retire_log rlog;
  int unsigned num_harts;  // traced harts, N + 1
  int unsigned ram_words;  // D

  // State of the current window.
  longint unsigned t_on;
  longint unsigned t_off;
  bit run_done;
  bit loop_busy;
  bit trace_enabled;
  int unsigned window_index;

  // Totals.
  int unsigned tot_words = 0;
  int unsigned tot_frames = 0;
  int unsigned tot_packets = 0;
  int unsigned tot_items = 0;
  int unsigned tot_insns[MaxHarts];
  int unsigned tot_traps[MaxHarts];
  int unsigned tot_irqs[MaxHarts];
  int unsigned tot_segments = 0;
  int unsigned tot_mismatches = 0;
  int unsigned tot_coverage = 0;
  int unsigned tot_decode_errors = 0;
  int unsigned tot_frame_errors = 0;
  int unsigned tot_lost = 0;
  int unsigned tot_drops = 0;
  int unsigned tot_starts = 0;
  int unsigned tot_skipped = 0;
  int unsigned tot_laps = 0;
  int unsigned tot_busy_reads = 0;
  int unsigned tot_busy_set = 0;
  int unsigned busy_stuck = 0;  // windows whose busy never read 0 in BusyPolls reads
  int unsigned tot_windows = 0;
  // With trig: per hart, the trigger windows (by the qualification above) opened and closed by a
  // record inside a traced interval.
  int unsigned tot_trig_opens[MaxHarts];
  int unsigned tot_trig_closes[MaxHarts];
  // Per-window results of the last window, for the tests' own checks.
  logic [31:0] last_status;
  int unsigned last_wptr;
  idscp_trace_pkt last_pkts[$];
  idscp_trace_decoder last_dec[MaxHarts];
  idscp_trace_checker last_chk[MaxHarts];

  string name;
  idscp_top_env env;
  idscp_top_image cc_img;
  idscp_top_image cmp_img;
  int unsigned hart_mask;

  function new(string name, idscp_top_env env);
    this.name = name;
    this.env = env;
    filter = new();
    foreach (tot_insns[h]) begin
      tot_insns[h] = 0;
      tot_traps[h] = 0;
      tot_irqs[h] = 0;
      tot_trig_opens[h] = 0;
      tot_trig_closes[h] = 0;
    end
  endfunction

  // ------------------------------------------------------------------------ register access
  task tr_write(logic [11:0] off, logic [31:0] v);
    env.apb.write(off, v);
  endtask

  task tr_read(logic [11:0] off, output logic [31:0] v);
    env.apb.read(off, v);
  endtask

  function logic [31:0] ctrl_word(bit enable);
    logic [31:0] v = '0;
    v[CtrlEnable] = enable;
    v[CtrlStop] = stop_mode;
    v[CtrlFullAddr] = full_addr;
    v[CtrlTsLsb+:2] = 2'(ts_mode);
    v[CtrlSink] = axi_sink;
    v[CtrlTrig] = trig;
    v[CtrlResyncLsb+:4] = 4'(resync);
    v[CtrlHartEnLsb+:8] = filter.hart_en & 8'((1 << num_harts) - 1);
    return v;
  endfunction

  // Mode, filter and sink registers, then a clear (trace disabled).
  task program_trace();
    tr_write(TrCtrl, ctrl_word(1'b0));
    tr_write(TrFilter, filter.filter_word());
    tr_write(TrAddrLo, filter.lo);
    tr_write(TrAddrHi, filter.hi);
    tr_write(TrAxiBase, axi_base);
    tr_write(TrAxiSize, axi_size);
    tr_write(TrCtrl, ctrl_word(1'b0) | (32'h1 << CtrlClear));
  endtask

  // t_on is the cycle in which the write's access phase ends (PREADY), in which TR_CTRL.enable
  // is written: the checker places each hart's first segment at or after it.
  task enable_trace();
    tr_write(TrCtrl, ctrl_word(1'b1));
    t_on = env.cycle();
    trace_enabled = 1'b1;
  endtask

  // Disables the trace and waits until the unit has written everything: TR_STATUS is polled for
  // busy = 0 at most BusyPolls times, then DrainCycles more cycles pass before the sink is read
  // (the chapter's latencies are a few cycles). With check_busy_idle, busy must clear and then
  // stay clear for BusyRereads more reads while the harts run on (nothing is held, written or
  // outstanding once the trace is disabled and flushed).
  task disable_trace();
    logic [31:0] st;
    bit cleared = 1'b0;
    longint unsigned t_start = env.cycle();
    tr_write(TrCtrl, ctrl_word(1'b0));
    t_off = env.cycle();
    idscp_report::info(name, $sformatf("disable write from cycle %0d to %0d", t_start, t_off));
    for (int unsigned n = 0; n < BusyPolls && !cleared; n++) begin
      tr_read(TrStatus, st);
      cleared = (st[StBusy] === 1'b0);
    end
    env.wait_cycles(DrainCycles);
    if (axi_sink) wait_axi_pointer();
    if (!cleared) busy_stuck++;
    if (!check_busy_idle) return;
    if (!cleared)
      idscp_report::error(
          name, $sformatf(
          "check busy_idle: TR_STATUS.busy still set %0d reads after the disable", BusyPolls));
    for (int unsigned k = 0; k < BusyRereads; k++) begin
      tr_read(TrStatus, st);
      tot_busy_reads++;
      if (st[StBusy] !== 1'b0) begin
        if (tot_busy_set++ < 5)
          idscp_report::error(name, $sformatf(
                              "check busy_idle: TR_STATUS 0x%08h, busy set %0d cycles %s",
                              st,
                              DrainCycles,
                              "after the disable and its drain"
                              ));
      end
    end
  endtask

  // System-memory sink: TR_AXI_WPTR unchanged over StableReads reads PollGap cycles apart, then
  // DrainCycles more for the writes still outstanding (a slow memory drains the FIFOs and the
  // funnel long after the disable; TR_STATUS.busy alone does not show the end).
  task wait_axi_pointer();
    logic [31:0] wp;
    logic [31:0] prev;
    int unsigned same = 0;
    int unsigned n = 0;
    tr_read(TrAxiWptr, prev);
    while (same < StableReads) begin
      env.wait_cycles(PollGap);
      tr_read(TrAxiWptr, wp);
      same = (wp == prev) ? same + 1 : 0;
      prev = wp;
      if (++n > BusyTimeoutPolls) begin
        idscp_report::error(name, "TR_AXI_WPTR still moving long after the disable");
        break;
      end
    end
    env.wait_cycles(DrainCycles);
  endtask

  // ------------------------------------------------------------------------ reading the trace
  task read_ram_word(int unsigned a, output logic [63:0] w);
    logic [31:0] lo;
    logic [31:0] hi;
    tr_write(TrRptr, a);
    tr_read(TrRdataLo, lo);
    tr_read(TrRdataHi, hi);
    w = {hi, lo};
  endtask

  // The words of the sink, oldest first.
  task read_trace(output logic [63:0] words[$], output logic [31:0] st);
    logic [31:0] wp;
    logic [63:0] w;
    words.delete();
    tr_read(TrStatus, st);
    if (axi_sink) begin
      int unsigned nwords = axi_size / 8;
      int unsigned first;
      int unsigned count;
      tr_read(TrAxiWptr, wp);
      last_wptr = wp;
      if (wp % 8 != 0 || wp > axi_size || (wp == axi_size && !(stop_mode && st[StFull])))
        idscp_report::error(name, $sformatf("TR_AXI_WPTR 0x%0h outside the buffer", wp));
      first = st[StWrapped] ? wp / 8 : 0;
      count = st[StWrapped] ? nwords : wp / 8;
      for (int unsigned k = 0; k < count; k++) begin
        int unsigned idx = (first + k) % nwords;
        words.push_back(env.axi_mem.read_dword({8'h00, axi_base + 8 * idx}));
      end
    end else begin
      int unsigned first;
      int unsigned count;
      tr_read(TrWptr, wp);
      last_wptr = wp;
      // Stop mode: D when the RAM is full.
      if (wp > ram_words || (wp == ram_words && !(stop_mode && st[StFull])))
        idscp_report::error(name, $sformatf("TR_WPTR %0d outside the trace RAM", wp));
      first = st[StWrapped] ? wp : 0;
      count = st[StWrapped] ? ram_words : wp;
      for (int unsigned k = 0; k < count; k++) begin
        read_ram_word((first + k) % ram_words, w);
        words.push_back(w);
      end
    end
  endtask

  // Timestamp flags by the mode and timestamps in the order of the frames.
  function void check_timestamps(ref idscp_trace_pkt pkts[$]);
    logic [62:0] prev = '0;
    bit have = 1'b0;
    int unsigned bad = 0;
    foreach (pkts[i]) begin
      bit exp = (ts_mode == TsNone) ? 1'b0 : (ts_mode == TsFormat3) ? pkts[i].format == 3 : 1'b1;
      if (pkts[i].has_ts !== exp) begin
        if (bad++ < 5)
          idscp_report::error(name, $sformatf(
                              "TR_CTRL.ts %0d, frame %s: timestamp flag %0d",
                              ts_mode,
                              pkts[i].convert2string(),
                              pkts[i].has_ts
                              ));
      end
      if (pkts[i].has_ts) begin
        if (have && pkts[i].ts < prev) begin
          if (bad++ < 5)
            idscp_report::error(
                name, $sformatf(
                "timestamp %0d after %0d: %s", pkts[i].ts, prev, pkts[i].convert2string()));
        end
        prev = pkts[i].ts;
        have = 1'b1;
      end
    end
    tot_frame_errors += bad;
  endfunction

  // A trigger's match on a retire record (debug chapter, TRIG_CTRL; trace chapter, "Trace start
  // and stop by triggers"): execute on the pc of a retired instruction, load and store on the
  // data address of a retired load or store; a trap record never matches.
  static function bit trig_match(idscp_trace_retire_log::rec_t r, bit [2:0] kind, word_t a,
                                 word_t m);
    if (r.trap) return 1'b0;
    if (kind[0] && ((r.pc ^ a) & ~m) == '0) return 1'b1;
    return r.mem_valid && (r.mem_write ? kind[2] : kind[1]) && ((r.mem_addr ^ a) & ~m) == '0;
  endfunction

  // Qualification by the trace window of the triggers: the flag is clear at the enable; a
  // record that matches the start trigger sets it and is traced, one that matches the stop
  // trigger is traced and clears it after it (both: traced alone); a trap record is traced while
  // the flag is set. Counts the trigger windows opened and closed inside [t_on, t_off].
  function void trig_qualified(int unsigned h, idscp_trace_checker c);
    bit flag = 1'b0;
    int unsigned opens = 0;
    int unsigned closes = 0;
    c.use_qual_set = 1'b1;
    c.qual_set.delete();
    foreach (rlog.recs[h][j]) begin
      idscp_trace_retire_log::rec_t r = rlog.recs[h][j];
      bit start_m = trig_set[h] && trig_match(
          r, trig_start_kind[h], trig_start[h], trig_start_mask[h]
      );
      bit stop_m = trig_set[h] && trig_match(r, trig_stop_kind[h], trig_stop[h], trig_stop_mask[h]);
      if (r.cycle < t_on) continue;
      if ((start_m || flag) && filter.qualifies(h, r.pc, r.priv)) c.qual_set[j] = 1'b1;
      if (r.cycle <= t_off && start_m && !flag) opens++;
      if (r.cycle <= t_off && stop_m && (start_m || flag)) closes++;
      if (start_m) flag = 1'b1;
      if (stop_m) flag = 1'b0;
    end
    tot_trig_opens[h] += opens;
    tot_trig_closes[h] += closes;
    if (opens != 0 || closes != 0)
      idscp_report::info(name, $sformatf(
                         "window %0d hart %0d: %0d trigger windows opened, %0d closed",
                         window_index,
                         h,
                         opens,
                         closes
                         ));
  endfunction

  // For a failing hart: its last packets and items, and its records around the last traced one.
  function void dump_tail(int unsigned h, ref idscp_trace_pkt pkts[$]);
    int unsigned n = 0;
    int unsigned lr = last_chk[h].last_rec;
    for (int i = pkts.size() - 1; i >= 0 && n < 4; i--) begin
      if (pkts[i].hart != h) continue;
      idscp_report::info(name, $sformatf(
                         "hart %0d last packets: %0d %s", h, i, pkts[i].convert2string()));
      n++;
    end
    for (int i = last_dec[h].items.size() - 1; i >= 0 && i + 4 >= last_dec[h].items.size(); i--)
    idscp_report::info(name, $sformatf(
                       "hart %0d item %0d: pc 0x%08h kind %0d tentative %0d",
                       h,
                       i,
                       last_dec[h].items[i].pc,
                       last_dec[h].items[i].kind,
                       last_dec[h].items[i].tentative
                       ));
    for (int j = int'(lr) - 4; j < int'(lr) + 4; j++) begin
      if (j < 0 || j >= rlog.recs[h].size()) continue;
      idscp_report::info(name, $sformatf(
                         "hart %0d record %0d: %s", h, j, rlog.rec2string(rlog.recs[h][j])));
    end
  endfunction

  // Decodes the words of one trace interval and compares them with the retire records.
  virtual function void check_window(logic [63:0] words[$], logic [31:0] st, bit complete);
    idscp_trace_parser parser = new("trace_parser", num_harts);
    idscp_trace_pkt pkts[$];
    int unsigned per_hart[MaxHarts];
    parser.parse(words, pkts);
    tot_words += words.size();
    tot_frames += parser.frames;
    tot_frame_errors += parser.frame_errors;
    // Stop mode writes whole frames only; in wrap mode the newest frame ends below the pointer.
    if (parser.cut_frames != 0)
      idscp_report::error(name, $sformatf(
                          "%0d frame(s) cut off at the end of the trace", parser.cut_frames));
    if (!st[StWrapped] && parser.skipped_words != 0)
      idscp_report::error(name, $sformatf(
                          "%0d word(s) before the first frame, not wrapped", parser.skipped_words));
    check_timestamps(pkts);
    last_pkts = pkts;
    foreach (per_hart[h]) per_hart[h] = 0;
    for (int unsigned h = 0; h < num_harts; h++) begin
      idscp_top_image img = (h == 0) ? cc_img : cmp_img;
      last_dec[h] = new($sformatf("trace_decoder_%0d", h), h, img, full_addr);
      last_chk[h] = new($sformatf("trace_checker_%0d", h), h, filter);
    end
    foreach (pkts[i]) begin
      if (pkts[i].hart >= num_harts) continue;
      per_hart[pkts[i].hart]++;
      last_dec[pkts[i].hart].process(pkts[i], i);
    end
    tot_packets += pkts.size();
    for (int unsigned h = 0; h < num_harts; h++) begin
      idscp_trace_decoder d = last_dec[h];
      idscp_trace_checker c = last_chk[h];
      if (!filter.hart_en[h] && per_hart[h] != 0)
        idscp_report::error(name, $sformatf(
                            "hart %0d is not enabled but has %0d packets", h, per_hart[h]));
      if (trig) trig_qualified(h, c);
      c.check(d, rlog.recs[h], t_on, t_off, complete);
      if (c.num_coverage != 0 || c.num_mismatches != 0 || d.num_errors != 0) dump_tail(h, pkts);
      if (c.num_items != 0 && c.last_rec < rlog.recs[h].size())
        idscp_report::info(name, $sformatf(
                           "window %0d hart %0d: last traced record at cycle %0d, next at %0d, %s",
                           window_index,
                           h,
                           rlog.recs[h][c.last_rec-1].cycle,
                           rlog.recs[h][c.last_rec].cycle,
                           $sformatf(
                               "disable write completed at %0d", t_off
                           )
                           ));
      tot_items += c.num_items;
      tot_insns[h] += c.num_insns;
      tot_traps[h] += c.num_traps;
      tot_irqs[h] += c.num_irqs;
      tot_segments += c.num_segments;
      tot_mismatches += c.num_mismatches;
      tot_coverage += c.num_coverage;
      tot_decode_errors += d.num_errors;
      tot_lost += d.num_lost;
      tot_starts += d.num_starts;
      tot_skipped += d.num_skipped;
      tot_laps += c.num_laps;
      if (per_hart[h] != 0 || c.num_items != 0)
        idscp_report::info(name, $sformatf(
                           {
                             "window %0d hart %0d: %0d packets, %0d segments, %0d items ",
                             "(%0d instructions, %0d exceptions, %0d interrupts), %0d mismatches, ",
                             "%0d coverage faults, %0d decode errors, %0d packets before a sync, ",
                             "%0d records in further laps of loops without branches"
                           },
                           window_index,
                           h,
                           per_hart[h],
                           c.num_segments,
                           c.num_items,
                           c.num_insns,
                           c.num_traps,
                           c.num_irqs,
                           c.num_mismatches,
                           c.num_coverage,
                           d.num_errors,
                           d.num_skipped,
                           c.num_laps
                           ));
    end
    tot_drops += st[StDropsLsb+:16];
    tot_windows++;
    idscp_report::info(name, $sformatf(
                       "window %0d: cycles %0d..%0d, %0d words, %0d frames, status 0x%08h",
                       window_index,
                       t_on,
                       t_off,
                       words.size(),
                       parser.frames,
                       st
                       ));
    window_index++;
  endfunction

  // Hook after each window's checks (the tests' own checks of status and coverage).
  virtual function void window_checked(logic [31:0] st);
    if (expect_complete) begin
      void'(idscp_report::check(
          st[StDropsLsb+:16] == 0 && st[StLostLsb+:8] == 0,
          name,
          $sformatf(
              "TR_STATUS 0x%08h: packets dropped", st)
      ));
    end
  endfunction

  task close_window();
    logic [63:0] words[$];
    logic [31:0] st;
    bit complete;
    disable_trace();
    read_trace(words, st);
    last_status = st;
    complete = expect_complete && st[StDropsLsb+:16] == 0 && !st[StFull] && !st[StWrapped];
    check_window(words, st, complete);
    window_checked(st);
  endtask

  task window_loop();
    logic [31:0] wp;
    while (!run_done) begin
      env.wait_cycles(PollCycles);
      if (run_done) break;
      if (axi_sink) tr_read(TrAxiWptr, wp);
      else tr_read(TrWptr, wp);
      if ((axi_sink ? wp / 8 : wp) >= window_words && more_windows) begin
        close_window();
        tr_write(TrCtrl, ctrl_word(1'b0) | (32'h1 << CtrlClear));
        if (run_done) trace_enabled = 1'b0;
        else enable_trace();
      end
    end
    loop_busy = 1'b0;
  endtask

  // ------------------------------------------------------------------------------- run hooks
  // Once, before the first run: starts the retire log.
  task start();
    num_harts = env.cfg.num_cmp_harts + 1;
    ram_words = env.cfg.trace_ram_bytes / 8;
    if (!env.cfg.trace) idscp_report::fatal(name, "the configuration has no trace unit");
    rlog = new(env.mon.vif);
    fork
      rlog.run();
    join_none
  endtask

  // Before the boot release of a run: images of the run, TR_CFG, trace programmed and enabled.
  task start_run(idscp_top_image cc_img, idscp_top_image cmp_img, int unsigned hart_mask);
    logic [31:0] cfg;
    this.cc_img = cc_img;
    this.cmp_img = cmp_img;
    this.hart_mask = hart_mask;
    rlog.clear();
    run_done = 1'b0;
    tr_read(TrCfg, cfg);
    void'(idscp_report::check(
        cfg[15:0] == ram_words && cfg[19:16] == num_harts,
        name,
        $sformatf(
            "TR_CFG 0x%08h, expected depth %0d and %0d harts", cfg, ram_words, num_harts)
    ));
    if (!trace_on) return;
    program_trace();
    enable_trace();
    if (!poll) return;
    loop_busy = 1'b1;
    fork
      window_loop();
    join_none
  endtask

  // Without poll: the next window, traced with the current knobs and filter (the unit
  // programmed and cleared, then enabled).
  task open_window();
    program_trace();
    enable_trace();
  endtask

  // After every hart of the run has finished: the last window.
  task finish_run();
    run_done = 1'b1;
    if (!trace_on) return;
    wait (!loop_busy);
    if (trace_enabled) close_window();
  endtask

  function void final_checks();
    int unsigned harts = expect_harts;
    if (harts == 0) harts = (hart_mask | 1) & filter.hart_en;
    idscp_report::info(name, $sformatf(
                       {
                         "trace totals: %0d windows, %0d words, %0d frames, %0d packets, ",
                         "%0d segments, %0d items, %0d start packets, %0d drops, %0d losses, ",
                         "%0d records in further laps of loops without branches, ",
                         "busy set in %0d of %0d status reads after the drain, ",
                         "%0d windows whose busy did not clear in %0d reads"
                       },
                       tot_windows,
                       tot_words,
                       tot_frames,
                       tot_packets,
                       tot_segments,
                       tot_items,
                       tot_starts,
                       tot_drops,
                       tot_lost,
                       tot_laps,
                       tot_busy_set,
                       tot_busy_reads,
                       busy_stuck,
                       BusyPolls
                       ));
    for (int unsigned h = 0; h < num_harts; h++) begin
      idscp_report::info(name, $sformatf(
                         "hart %0d: %0d traced instructions, %0d exceptions, %0d interrupts",
                         h,
                         tot_insns[h],
                         tot_traps[h],
                         tot_irqs[h]
                         ));
      if (harts[h] && tot_insns[h] == 0)
        idscp_report::error(name, $sformatf("hart %0d: no traced instruction", h));
      if (expect_traps[h] && tot_traps[h] == 0)
        idscp_report::error(name, $sformatf("hart %0d: no traced exception", h));
      if (expect_irqs[h] && tot_irqs[h] == 0)
        idscp_report::error(name, $sformatf("hart %0d: no traced interrupt", h));
    end
    void'(idscp_report::check(
        tot_mismatches == 0,
        name,
        $sformatf(
            "%0d reconstructed segments differ from the retire records", tot_mismatches)
    ));
    void'(idscp_report::check(
        tot_coverage == 0,
        name,
        $sformatf(
            "%0d retire records traced or missing against the filter", tot_coverage)
    ));
    void'(idscp_report::check(
        tot_decode_errors == 0, name, $sformatf("%0d decode errors", tot_decode_errors)
    ));
    void'(idscp_report::check(
        tot_frame_errors == 0, name, $sformatf("%0d frame errors", tot_frame_errors)
    ));
  endfunction

endclass
