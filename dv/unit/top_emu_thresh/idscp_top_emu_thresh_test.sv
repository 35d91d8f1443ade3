// idscp_top_emu_thresh_test: the corrected-event counter and threshold interrupt of the error
// management unit at the top level (server-main and bring-up; firmware emu_thresh_cc on the
// control core alone, whose phases are described in dv/tests/cases/emu_thresh_cc.c). Corrected
// ITCM events (check-bit flips injected through the ITCM injection register) count in record
// bank 0 with B_CTRL = threshold interrupt enable only. The firmware checks the counts, the
// flag in SUMMARY, its interrupt handler's entries and the count each one read; this class
// checks, from the log of idscp_top_emu_thresh_probes.svh, with the expected values of
// doc/units/emu.rst:
// * the image leaves the test word's ITCM row and the 64 bytes before it free (no fetch of it);
// * every ITCM event is corrected and comes 2 cycles after a RAM read of the row (Latency: the
//   TCM raises its event 2 cycles after the RAM read); the firmware's 15 events are all seen;
// * counter (Intake rule 6, Registers): each event adds one to the count in cycle e + 3
//   (Latency), except at 0xFFFF, where the count stays (saturating); a B_CE_COUNT write accepted
//   in cycle w shows in w + 1 (Register-write effects);
// * flag and interrupt (Record banks, Interrupt and outputs, Latency, Register-write effects):
//   the flag rises only with threshold != 0 and count >= threshold, in cycle e + 4 after the
//   event that makes the count reach the threshold, and falls in w + 2 after a count or
//   threshold write that removes the condition; irq_o follows the flag in the same cycle while
//   B_CTRL[1] is set and a B_CTRL write in w + 1; the control core's mip bit 16 follows irq_o one
//   cycle later (Latency: irq_o in cycle 4, pending in the control core in cycle 5). No flag and
//   no interrupt below the threshold (phase 1) or with threshold 0 (phase 4); four flag rises
//   and five interrupts in all, at counts N, N, N + 1, 0xFFFF and 0xFFFF;
// * the firmware's report (interrupts taken, count read by each handler entry, events provoked)
//   and verdict, and the retire stream against the reference model (idscp_top_sys_sb applies the
//   interrupts the design takes).
// The latencies are printed ("EMU threshold latency"); the log is printed after a failure or with
// +dump_th_log.
class idscp_top_emu_thresh_test extends idscp_top_sys_test;

  // emu_thresh_cc.c
  localparam int unsigned ThreshN = 4;
  localparam int unsigned NumEvents = 15;
  localparam int unsigned NumIrqs = 5;
  localparam int unsigned NumFlagRises = 4;
  localparam word_t CountMax = 32'hFFFF;
  localparam int unsigned AuxIrqs = 0;
  localparam int unsigned AuxLog = 1;
  localparam int unsigned AuxEvents = 6;
  localparam word_t FetchMargin = 32'h40;
  localparam word_t RowBytes = 32'h8;
  // doc/units/emu.rst, Latency and Register-write effects (cycles).
  localparam longint unsigned LatReadToEvent = 2;
  localparam longint unsigned LatEventToCount = 3;
  localparam longint unsigned LatEventToFlag = 4;
  localparam longint unsigned LatCountWrite = 1;
  localparam longint unsigned LatWriteToFlag = 2;
  localparam longint unsigned LatCtrlToIrq = 1;
  localparam longint unsigned LatIrqToMip = 1;

  word_t irq_counts[NumIrqs];
  // Measured latencies by name, for the figures.
  longint unsigned lat_min[string];
  longint unsigned lat_max[string];
  int unsigned lat_n[string];

  function new(string name, idscp_top_env env);
    super.new(name, env);
    irq_counts = '{ThreshN, ThreshN, ThreshN + 1, CountMax, CountMax};
  endfunction

  virtual function void configure();
    cc_prog = "emu_thresh_cc";
    // No compute hart runs: the firmware's image stands in for the compute image.
    cmp_prog = "emu_thresh_cc";
    hart_mask = 0;
    max_cycles = 400000;
  endfunction

  static function bit is_write(emu_th_kind_e k);
    return k == EMU_TH_COUNT_WR || k == EMU_TH_THRESH_WR || k == EMU_TH_CTRL_WR;
  endfunction

  // Index of the last entry before entry i (earlier cycle) whose kind is in kinds; -1: none.
  function int cause_of(int i, emu_th_kind_e kinds[$]);
    for (int j = i - 1; j >= 0; j--) begin
      if (emu_th_log[j].cycle >= emu_th_log[i].cycle) continue;
      foreach (kinds[k]) if (emu_th_log[j].kind == kinds[k]) return j;
    end
    return -1;
  endfunction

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
            "%s: %0d cycles at cycle %0d (phase 0x%0h), chapter: %0d",
            what,
            got,
            emu_th_log[i].cycle,
            emu_th_log[i].phase,
            want)
    ));
  endfunction

  function void check_image();
    int unsigned n = 0;
    foreach (cc_img.bytes[a]) begin
      if (a >= EmuThWord - FetchMargin && a < EmuThWord + RowBytes) n++;
    end
    void'(idscp_report::check(
        n == 0,
        name,
        $sformatf(
            "the firmware image holds %0d bytes at or just below the test row 0x%08h", n, EmuThWord)
    ));
  endfunction

  // Events: corrected, after a RAM read of the row; the count they add, or saturation.
  function void check_events();
    int unsigned n = 0;
    foreach (emu_th_log[i]) begin
      emu_th_entry_t e = emu_th_log[i];
      int r;
      if (e.kind != EMU_TH_EVENT) continue;
      n++;
      void'(idscp_report::check(
          e.value == word_t'(idscp_pkg::SEV_CORRECTED),
          name,
          $sformatf(
              "ITCM event of severity %0d at cycle %0d", e.value, e.cycle)
      ));
      r = cause_of(i, '{EMU_TH_RAM_READ});
      if (r < 0)
        idscp_report::error(name, $sformatf("event at cycle %0d without a RAM read", e.cycle));
      else note_lat("RAM read to event", e.cycle - emu_th_log[r].cycle, LatReadToEvent, i);
      for (int k = i + 1; k < emu_th_log.size(); k++) begin
        if (emu_th_log[k].kind != EMU_TH_COUNT_CHG) continue;
        if (e.count < CountMax) begin
          note_lat("event to count", emu_th_log[k].cycle - e.cycle, LatEventToCount, k);
          void'(idscp_report::check(
              emu_th_log[k].value == e.count + 1,
              name,
              $sformatf(
                  "event at cycle %0d: count 0x%0h after 0x%0h",
                  e.cycle,
                  emu_th_log[k].value,
                  e.count)
          ));
        end else begin
          int w = cause_of(k, '{EMU_TH_EVENT, EMU_TH_COUNT_WR});
          void'(idscp_report::check(
              w >= 0 && emu_th_log[w].kind == EMU_TH_COUNT_WR,
              name,
              $sformatf(
                  "count left 0x%0h without a write (cycle %0d): not saturating",
                  CountMax,
                  emu_th_log[k].cycle)
          ));
          lat_n["events at 0xFFFF, count kept"]++;
        end
        break;
      end
    end
    void'(idscp_report::check(
        n == NumEvents, name, $sformatf("%0d ITCM events seen, expected %0d", n, NumEvents)
    ));
  endfunction

  function void check_edges();
    word_t thresh = '0;
    int unsigned flag_rises = 0;
    int unsigned irq_rises = 0;
    foreach (emu_th_log[i]) begin
      emu_th_entry_t e = emu_th_log[i];
      int c;
      case (e.kind)
        EMU_TH_THRESH_WR: thresh = e.value & CountMax;
        EMU_TH_COUNT_CHG: begin
          c = cause_of(i, '{EMU_TH_EVENT, EMU_TH_COUNT_WR});
          if (c >= 0 && emu_th_log[c].kind == EMU_TH_COUNT_WR) begin
            note_lat("count write to count", e.cycle - emu_th_log[c].cycle, LatCountWrite, i);
            void'(idscp_report::check(
                e.value == (emu_th_log[c].value & CountMax),
                name,
                $sformatf(
                    "count 0x%0h after a write of 0x%0h", e.value, emu_th_log[c].value)
            ));
          end
        end
        EMU_TH_FLAG_RISE: begin
          flag_rises++;
          void'(idscp_report::check(
              thresh != 0 && e.count >= thresh,
              name,
              $sformatf(
                  "flag rose at cycle %0d with count 0x%0h, threshold 0x%0h",
                  e.cycle,
                  e.count,
                  thresh)
          ));
          c = cause_of(i, '{EMU_TH_EVENT, EMU_TH_COUNT_WR, EMU_TH_THRESH_WR});
          if (c < 0) idscp_report::error(name, "flag rose without a cause");
          else if (emu_th_log[c].kind == EMU_TH_EVENT)
            note_lat("event to flag", e.cycle - emu_th_log[c].cycle, LatEventToFlag, i);
          else note_lat("write to flag", e.cycle - emu_th_log[c].cycle, LatWriteToFlag, i);
        end
        EMU_TH_FLAG_FALL: begin
          c = cause_of(i, '{EMU_TH_EVENT, EMU_TH_COUNT_WR, EMU_TH_THRESH_WR});
          if (c < 0 || !is_write(emu_th_log[c].kind))
            idscp_report::error(name, $sformatf("flag fell at cycle %0d without a write", e.cycle));
          else note_lat("write to flag", e.cycle - emu_th_log[c].cycle, LatWriteToFlag, i);
        end
        EMU_TH_IRQ_RISE, EMU_TH_IRQ_FALL: begin
          if (e.kind == EMU_TH_IRQ_RISE) begin
            void'(idscp_report::check(
                irq_rises < NumIrqs && e.count == irq_counts[irq_rises],
                name,
                $sformatf(
                    "interrupt %0d at count 0x%0h, expected 0x%0h",
                    irq_rises,
                    e.count,
                    (irq_rises < NumIrqs) ? irq_counts[irq_rises] : 0)
            ));
            irq_rises++;
          end
          c = cause_of(i, '{EMU_TH_EVENT, EMU_TH_COUNT_WR, EMU_TH_THRESH_WR, EMU_TH_CTRL_WR});
          if (c < 0) idscp_report::error(name, $sformatf("irq_o edge at cycle %0d", e.cycle));
          else if (emu_th_log[c].kind == EMU_TH_EVENT && e.kind == EMU_TH_IRQ_RISE)
            note_lat("event to irq_o", e.cycle - emu_th_log[c].cycle, LatEventToFlag, i);
          else if (emu_th_log[c].kind == EMU_TH_CTRL_WR)
            note_lat("B_CTRL write to irq_o", e.cycle - emu_th_log[c].cycle, LatCtrlToIrq, i);
          else if (is_write(emu_th_log[c].kind))
            note_lat("count or threshold write to irq_o", e.cycle - emu_th_log[c].cycle,
                     LatWriteToFlag, i);
          else idscp_report::error(name, $sformatf("irq_o fell at cycle %0d on an event", e.cycle));
        end
        EMU_TH_MIP_RISE, EMU_TH_MIP_FALL: begin
          c = cause_of(i, '{(e.kind == EMU_TH_MIP_RISE) ? EMU_TH_IRQ_RISE : EMU_TH_IRQ_FALL});
          if (c < 0) idscp_report::error(name, $sformatf("mip[16] edge at cycle %0d", e.cycle));
          else note_lat("irq_o to mip[16]", e.cycle - emu_th_log[c].cycle, LatIrqToMip, i);
        end
        default: ;
      endcase
      if ((e.phase == EmuThPhaseBelow || e.phase == EmuThPhaseOff) &&
          (e.kind == EMU_TH_FLAG_RISE || e.kind == EMU_TH_IRQ_RISE || e.kind == EMU_TH_MIP_RISE))
        idscp_report::error(
            name, $sformatf(
            "flag or interrupt at cycle %0d in phase 0x%0h (count 0x%0h)", e.cycle, e.phase, e.count
            ));
    end
    void'(idscp_report::check(
        flag_rises == NumFlagRises,
        name,
        $sformatf(
            "%0d flag rises, expected %0d", flag_rises, NumFlagRises)
    ));
    void'(idscp_report::check(
        irq_rises == NumIrqs, name, $sformatf("%0d interrupts, expected %0d", irq_rises, NumIrqs)
    ));
  endfunction

  task check_report();
    word_t v;
    read_word(AuxBase + 4 * AuxIrqs, v);
    void'(idscp_report::check(
        v == NumIrqs, name, $sformatf("firmware took %0d interrupts, expected %0d", v, NumIrqs)
    ));
    for (int unsigned k = 0; k < NumIrqs; k++) begin
      read_word(AuxBase + 4 * (AuxLog + k), v);
      void'(idscp_report::check(
          v == irq_counts[k],
          name,
          $sformatf(
              "handler entry %0d read count 0x%0h, expected 0x%0h", k, v, irq_counts[k])
      ));
    end
    read_word(AuxBase + 4 * AuxEvents, v);
    void'(idscp_report::check(
        v == NumEvents, name, $sformatf("firmware provoked %0d events, expected %0d", v, NumEvents)
    ));
  endtask

  // The log, for reading a failure.
  function void dump_log();
    foreach (emu_th_log[i])
    $display(
        "emu_th log %0d: cycle %0d phase 0x%0h %s value 0x%0h count 0x%0h",
        i,
        emu_th_log[i].cycle,
        emu_th_log[i].phase,
        emu_th_log[i].kind.name(),
        emu_th_log[i].value,
        emu_th_log[i].count
    );
  endfunction

  function void print_latencies();
    foreach (lat_n[what]) begin
      if (!lat_min.exists(what)) begin
        $display("EMU threshold: %s: %0d", what, lat_n[what]);
        continue;
      end
      $display("EMU threshold latency, %s: %0d..%0d cycles over %0d measurements (%s)", what,
               lat_min[what], lat_max[what], lat_n[what], make_cmd);
    end
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    void'(idscp_report::check(
        emu_th_phase == EmuThPhaseEnd,
        name,
        $sformatf(
            "firmware stopped in phase 0x%0h", emu_th_phase)
    ));
    check_image();
    check_events();
    check_edges();
    check_report();
    if (idscp_report::failed() || $test$plusargs("dump_th_log")) dump_log();
    print_latencies();
  endtask

endclass
