// idscp_emu_test: directed phases and random traffic of the EMU bench (see tb_emu.sv for the list
// and for the readings of the chapter this test takes). Every phase only produces stimulus; the
// bench compares every cycle with the reference model.
class idscp_emu_test extends idscp_test;

  localparam idscp_pkg::addr_t EmuBase = idscp_regmap_pkg::EmuBase;
  localparam idscp_pkg::addr_t InjBase = idscp_regmap_pkg::InjectBase;
  localparam int unsigned Stride = idscp_regmap_pkg::EmuBankStride;
  localparam int unsigned BlockBytes = 4096;
  localparam int unsigned BudgetCycles = 2;  // customer's budget: event to record and irq_o
  localparam int unsigned ChapterLatency = 2;  // chapter: record valid and irq_o in e + 2
  localparam int unsigned RandomCycles = 60_000;
  localparam int unsigned ResetOneIn = 4000;  // random phase: a reset about every so many cycles
  localparam logic [15:0] CountMax = 16'hFFFF;
  localparam int unsigned NumSevs = 4;
  localparam int unsigned NumSrcIds = 32;
  localparam int unsigned SeqLo = idscp_ref_emu::SeqLo;
  localparam int unsigned SeqW = idscp_ref_emu::SeqW;
  localparam int unsigned NumUpsetRegs = `IDSCP_EMU_UPSET_NUM;
  localparam int unsigned UpsetOneIn = 64;  // random phase: an upset about every so many cycles
  // Edges from an upset to the voter event's record: voter_err_o, input register, record.
  localparam int unsigned UpsetToRecord = 3;

  idscp_emu_bench b;
  idscp_emu_checks chk;
  int unsigned nbanks;
  int unsigned ninj;
  int unsigned src_of_bank[];  // one source id of each bank
  int unsigned voter_bank;  // bank of ERR_SRC_EMU_VOTER

  function new(idscp_emu_bench b, idscp_emu_checks chk);
    super.new("emu_test");
    this.b = b;
    this.chk = chk;
    nbanks = b.m.num_banks;
    ninj = b.m.num_inj;
    src_of_bank = new[nbanks];
    for (int s = NumSrcIds - 1; s >= 0; s--) src_of_bank[b.m.bank_of(5'(s))] = s;
    voter_bank = b.m.bank_of(idscp_pkg::ERR_SRC_EMU_VOTER);
  endfunction

  // Kind and path of a register of the upset table.
  function string upset_kind(int unsigned idx);
    case (idx)
      `define IDSCP_EMU_UPSET_REG(IDX, KIND, PATH) IDX: return KIND;
      `include "idscp_emu_upset_paths.svh"
      `undef IDSCP_EMU_UPSET_REG
      default: return "";
    endcase
  endfunction

  function string upset_path(int unsigned idx);
    case (idx)
      `define IDSCP_EMU_UPSET_REG(IDX, KIND, PATH) IDX: return `"PATH`";
      `include "idscp_emu_upset_paths.svh"
      `undef IDSCP_EMU_UPSET_REG
      default: return "";
    endcase
  endfunction

  // ------------------------------------------------------------------------------ utilities
  function idscp_pkg::addr_t bank_reg(int unsigned bank, logic [11:0] off);
    return EmuBase + bank * Stride + off;
  endfunction

  task wr(idscp_pkg::addr_t addr, idscp_pkg::word_t data, logic [3:0] strb = 4'hF,
          idscp_pkg::rb_master_e master = idscp_pkg::RB_MST_CC);
    idscp_emu_item it;
    it = new();
    it.set_rb(master, addr, 1'b1, data, strb);
    b.step(it);
  endtask

  task rd(idscp_pkg::addr_t addr, idscp_pkg::rb_master_e master = idscp_pkg::RB_MST_CC);
    idscp_emu_item it;
    it = new();
    it.set_rb(master, addr, 1'b0);
    b.step(it);
  endtask

  task inj_wr(int unsigned k, idscp_pkg::word_t data, logic [3:0] strb = 4'hF,
              idscp_pkg::rb_master_e master = idscp_pkg::RB_MST_CC, logic [31:0] done = '0);
    idscp_emu_item it;
    it = new();
    it.set_inj(master, InjBase + 4 * k, 1'b1, data, strb);
    it.inj_done = done[NumInj-1:0];
    b.step(it);
  endtask

  task inj_rd(int unsigned k, idscp_pkg::rb_master_e master = idscp_pkg::RB_MST_CC);
    idscp_emu_item it;
    it = new();
    it.set_inj(master, InjBase + 4 * k, 1'b0);
    b.step(it);
  endtask

  task one_event(logic [4:0] src, idscp_pkg::err_sev_e sev,
                 idscp_pkg::err_port_e port = idscp_pkg::ERR_PORT_ITCM);
    idscp_emu_item it;
    it = new();
    it.add_event(port, src, sev, 3'($urandom()), $urandom(), 16'($urandom()));
    b.step(it);
  endtask

  // B_STATUS write carrying the bank's current sequence number (what firmware read last), or
  // another number when stale is set.
  task status_wr(int unsigned bank, idscp_pkg::word_t bits, logic [3:0] strb = 4'hF,
                 bit stale = 1'b0);
    idscp_pkg::word_t d;
    logic [SeqW-1:0] s;
    s = b.m.seq[bank];
    if (stale) s = s - SeqW'($urandom_range(1, 2 ** SeqW - 1));
    d = bits;
    d[SeqLo+:SeqW] = s;
    wr(bank_reg(bank, idscp_regmap_pkg::EMU_B_STATUS), d, strb);
  endtask

  task clear_bank(int unsigned bank);
    status_wr(bank, 32'h0000_0801);
  endtask

  task read_bank(int unsigned bank);
    rd(bank_reg(bank, idscp_regmap_pkg::EMU_B_STATUS));
    rd(bank_reg(bank, idscp_regmap_pkg::EMU_B_ADDR));
    rd(bank_reg(bank, idscp_regmap_pkg::EMU_B_SYNDROME));
    rd(bank_reg(bank, idscp_regmap_pkg::EMU_B_CE_COUNT));
    rd(bank_reg(bank, idscp_regmap_pkg::EMU_B_CE_THRESH));
    rd(bank_reg(bank, idscp_regmap_pkg::EMU_B_CTRL));
    rd(EmuBase + idscp_regmap_pkg::EMU_SUMMARY);
  endtask

  // bits with the bank's current sequence number in [23:16].
  function idscp_pkg::word_t seq_bits(int unsigned bank, idscp_pkg::word_t bits);
    bits[SeqLo+:SeqW] = b.m.seq[bank];
    return bits;
  endfunction

  function idscp_pkg::rb_master_e master_of(int unsigned i);
    return idscp_pkg::rb_master_e'(i);
  endfunction

  // INJ[k] word of the register chapter: [0] armed, [1] two, [8:2] bit_a, [15:9] bit_b.
  function idscp_pkg::word_t inj_word(bit armed, bit two, logic [6:0] bit_a, logic [6:0] bit_b);
    return {16'h0, bit_b, bit_a, two, armed};
  endfunction

  // ------------------------------------------------------------------------------ phases
  task phase_reset_values();
    b.phase = "reset_values";
    for (int m = 0; m < 4; m++) begin
      for (int unsigned bk = 0; bk < nbanks; bk++) begin
        for (int unsigned off = 0; off < Stride; off += 4) rd(bank_reg(bk, off), master_of(m));
      end
      rd(EmuBase + idscp_regmap_pkg::EMU_SUMMARY, master_of(m));
      for (int unsigned k = 0; k <= ninj; k++) inj_rd(k, master_of(m));
    end
  endtask

  // Every word of both blocks by every master (holes answered with error), byte addresses.
  task phase_access_map();
    b.phase = "access_map";
    for (int m = 0; m < 4; m++) begin
      for (int unsigned off = 0; off < BlockBytes; off += 4) begin
        idscp_emu_item it;
        it = new();
        it.set_rb(master_of(m), EmuBase + off + (off / 4) % 4, 1'b0);
        it.set_inj(master_of(m), InjBase + off + (off / 8) % 4, 1'b0);
        b.step(it);
      end
    end
    // Writes of every master to every EMU register (ignored unless CC) and every hole.
    for (int m = 3; m >= 0; m--) begin
      for (int unsigned off = 0; off < BlockBytes; off += (off < 12'h840 ? 4 : 64)) begin
        wr(EmuBase + off, $urandom(), 4'($urandom()), master_of(m));
        rd(EmuBase + off, master_of(m));
      end
      for (int unsigned k = 0; k < ninj + 4; k++) begin
        inj_wr(k, $urandom() & 32'hFFFF_FFFE, 4'hF, master_of(m));
        inj_rd(k, master_of(m));
      end
    end
    for (int unsigned k = 0; k < ninj; k++) inj_wr(k, 0);
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      clear_bank(bk);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 0);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_THRESH), 0);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), 1);
    end
    b.idle(4);
  endtask

  // Latency from events_i to a record read as valid and to irq_o, measured on the design.
  task phase_latency();
    b.phase = "latency";
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      int unsigned e;
      int read_lat;
      int irq_lat;
      idscp_emu_item it;
      b.idle(4);
      e = b.cycle;
      b.obs_q.delete();
      it = new();
      it.add_event(idscp_pkg::ERR_PORT_DTCM0, 5'(src_of_bank[bk]), idscp_pkg::SEV_UNCORRECTED, 3'd1,
                   32'h1000_0000 + bk, 16'h00A5);
      b.step(it);  // cycle e
      irq_lat = -1;
      for (int d = 1; d <= 4; d++) begin
        it = new();
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS), 1'b0);
        b.step(it);  // cycle e + d: irq_o of this cycle compared, read accepted
        if (irq_lat < 0 && b.irq_seen) irq_lat = d;
      end
      b.idle(2);
      if (irq_lat < 0 && b.irq_seen) irq_lat = 5;
      read_lat = -1;
      foreach (b.obs_q[i]) begin
        if (!b.obs_q[i].inj && b.obs_q[i].rsp.rdata[0] && read_lat < 0) begin
          read_lat = b.obs_q[i].cycle - 1 - e;
        end
      end
      idscp_report::info(
          "latency", $sformatf(
          "bank %0d: events_i -> record read valid %0d, irq_o %0d", bk, read_lat, irq_lat));
      idscp_report::info("latency", $sformatf(
                         "(cycles; chapter %0d, budget <= %0d)", ChapterLatency, BudgetCycles));
      chk.check(read_lat == ChapterLatency, "latency", $sformatf(
                "bank %0d record latency %0d, chapter %0d", bk, read_lat, ChapterLatency));
      chk.check(irq_lat == ChapterLatency, "latency", $sformatf(
                "bank %0d irq_o latency %0d, chapter %0d", bk, irq_lat, ChapterLatency));
      chk.check(read_lat >= 0 && read_lat <= BudgetCycles, "latency_budget", $sformatf(
                "bank %0d record latency %0d over the budget %0d", bk, read_lat, BudgetCycles));
      chk.check(irq_lat >= 0 && irq_lat <= BudgetCycles, "latency_budget", $sformatf(
                "bank %0d irq_o latency %0d over the budget %0d", bk, irq_lat, BudgetCycles));
      read_bank(bk);
      clear_bank(bk);
    end
    b.idle(4);
  endtask

  // Same-cycle events: all sixteen ports into one bank, and spread over several banks.
  task phase_same_cycle();
    idscp_emu_item it;
    b.phase = "same_cycle";
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      for (int rep = 0; rep < 3; rep++) begin
        it = new();
        for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
          it.add_event(idscp_pkg::err_port_e'(p), 5'(src_of_bank[bk]),
                       idscp_pkg::err_sev_e'(rep == 2 ? 2 : $urandom_range(NumSevs - 1)), 3'(p),
                       32'h2000_0000 + p, 16'(p));
        end
        b.step(it);
        b.idle(2);
        read_bank(bk);
        clear_bank(bk);
        b.idle(2);
      end
    end
    for (int rep = 0; rep < 40; rep++) begin
      it = new();
      for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
        if ($urandom_range(1)) begin
          it.add_event(idscp_pkg::err_port_e'(p), 5'($urandom_range(NumSrcIds - 1)),
                       idscp_pkg::err_sev_e'($urandom_range(NumSevs - 1)), 3'($urandom()),
                       $urandom(), 16'($urandom()));
        end
      end
      b.step(it);
      b.idle(3);
      for (int unsigned bk = 0; bk < nbanks; bk++) rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
      rd(EmuBase + idscp_regmap_pkg::EMU_SUMMARY);
      for (int unsigned bk = 0; bk < nbanks; bk++) if ($urandom_range(1)) clear_bank(bk);
    end
    for (int unsigned bk = 0; bk < nbanks; bk++) clear_bank(bk);
    b.idle(4);
  endtask

  // Overwrite by severity, and overflow, one event at a time into bank 0.
  task phase_severity();
    logic [4:0] s;
    b.phase = "severity";
    s = 5'(src_of_bank[0]);
    one_event(s, idscp_pkg::SEV_CORRECTED);
    b.idle(2);
    read_bank(0);
    one_event(s, idscp_pkg::SEV_DEFERRED);  // overwrites, sets overflow
    b.idle(2);
    read_bank(0);
    status_wr(0, 32'h800);  // clear overflow only
    one_event(s, idscp_pkg::SEV_DEFERRED);  // equal severity: overflow only
    b.idle(2);
    read_bank(0);
    one_event(s, idscp_pkg::SEV_CORRECTED);
    one_event(s, idscp_pkg::SEV_FATAL);
    one_event(s, idscp_pkg::SEV_UNCORRECTED);
    b.idle(3);
    read_bank(0);
    status_wr(0, 32'h1, 4'h5);  // valid only
    b.idle(3);
    read_bank(0);  // old fields remain readable
    clear_bank(0);
    b.idle(3);
  endtask

  // Counter, threshold and saturation.
  task phase_counter();
    idscp_emu_item it;
    b.phase = "counter";
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), 32'h2);  // threshold interrupt only
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_THRESH), 5);
      for (int i = 0; i < 8; i++) begin
        one_event(5'(src_of_bank[bk]), idscp_pkg::SEV_CORRECTED, idscp_pkg::err_port_e'(i));
        rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT));
        rd(EmuBase + idscp_regmap_pkg::EMU_SUMMARY);
      end
      b.idle(4);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 32'hFFF5, 4'h1);  // low byte only
      b.idle(2);
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT));
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 32'hFFF0);
      for (int rep = 0; rep < 3; rep++) begin
        it = new();
        for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
          it.add_event(idscp_pkg::err_port_e'(p), 5'(src_of_bank[bk]), idscp_pkg::SEV_CORRECTED);
        end
        b.step(it);
      end
      b.idle(4);
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT));
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_THRESH), 0);  // threshold off
      b.idle(3);
      rd(EmuBase + idscp_regmap_pkg::EMU_SUMMARY);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 0);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), 32'h1);
      clear_bank(bk);
    end
    b.idle(4);
  endtask

  // A clear (W1C) or a count write in the cycle its bank takes an event or an increment.
  task phase_clear_race();
    idscp_emu_item it;
    b.phase = "clear_race";
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      for (int variant = 0; variant < 4; variant++) begin
        one_event(5'(src_of_bank[bk]), idscp_pkg::SEV_DEFERRED);
        one_event(5'(src_of_bank[bk]), idscp_pkg::SEV_CORRECTED);  // overflow
        b.idle(2);
        // Event on events_i in cycle w - 1, clear accepted in cycle w: same intake cycle.
        one_event(5'(src_of_bank[bk]), idscp_pkg::err_sev_e'(variant));
        it = new();
        // The clear carries the number of the record before the event (the same-cycle case).
        case (variant)
          0: it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, 0), 1'b1, seq_bits(bk, 32'h1));
          1: it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, 0), 1'b1, seq_bits(bk, 32'h800));
          2: it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, 0), 1'b1, seq_bits(bk, 32'h801));
          default:
          it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, 0), 1'b1, seq_bits(bk, 32'h801), 4'h6);
        endcase
        b.step(it);
        b.idle(2);
        read_bank(bk);
        clear_bank(bk);
      end
      // Count write racing the increment of the events of cycle w - 2.
      it = new();
      it.add_event(idscp_pkg::ERR_PORT_IC, 5'(src_of_bank[bk]), idscp_pkg::SEV_CORRECTED);
      it.add_event(idscp_pkg::ERR_PORT_DC, 5'(src_of_bank[bk]), idscp_pkg::SEV_CORRECTED);
      b.step(it);
      b.idle(1);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 32'h100);
      b.idle(2);
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT));
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 0);
      clear_bank(bk);
    end
    b.idle(4);
  endtask

  // Record sequence number and stale clears: the number read with a record, a clear with that
  // number, a clear with an older number after an event landed between the read and the clear
  // (ignored and counted), the same-cycle cases (a clear with the current number in the intake
  // cycle of an event; a clear with the number of one cycle earlier), clears of masters other
  // than the control core, writes without clear bits, and more than 256 changes of one record.
  task phase_seq();
    idscp_emu_item it;
    b.phase = "seq";
    rd(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS);
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      logic [4:0] s;
      logic [SeqW-1:0] n_read;
      s = 5'(src_of_bank[bk]);
      // Firmware's sequence: read, event of higher severity in between, clear with the old number.
      one_event(s, idscp_pkg::SEV_CORRECTED);
      b.idle(2);
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
      n_read = b.m.seq[bk];
      one_event(s, idscp_pkg::SEV_UNCORRECTED);
      b.idle(2);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS), {8'h0, n_read, 16'h0801});  // stale
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));  // record survives, new number
      rd(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS);
      clear_bank(bk);  // read and clear with the current number
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
      // Stale clear of each bit alone, and of an empty record.
      one_event(s, idscp_pkg::SEV_DEFERRED);
      one_event(s, idscp_pkg::SEV_DEFERRED);
      b.idle(2);
      status_wr(bk, 32'h1, 4'hF, 1'b1);
      status_wr(bk, 32'h800, 4'hF, 1'b1);
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
      clear_bank(bk);
      status_wr(bk, 32'h801, 4'hF, 1'b1);
      status_wr(bk, 32'h801);  // matching clear of an empty record
      // Writes without clear bits, and writes of other masters, with a stale number.
      status_wr(bk, 32'h0000_0000, 4'hF, 1'b1);
      status_wr(bk, 32'h0000_07FE, 4'hF, 1'b1);
      status_wr(bk, 32'h801, 4'h4, 1'b1);  // clear bits without their strobes
      one_event(s, idscp_pkg::SEV_FATAL);
      b.idle(2);
      status_wr(bk, 32'h801, 4'h3);  // the current number without strobe 2: stale
      status_wr(bk, 32'h801, 4'h7);
      for (int m = 1; m < 4; m++) begin
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS), 32'h00A5_0801, 4'hF, master_of(m));
      end
      rd(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS);
      // Same cycle: a clear with the current number accepted in the intake cycle of an event.
      for (int v = 0; v < 4; v++) begin
        one_event(s, idscp_pkg::SEV_DEFERRED);
        b.idle(2);
        one_event(s, idscp_pkg::err_sev_e'(v));
        it = new();
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS), 1'b1,
                  seq_bits(bk, 32'h801));
        b.step(it);
        b.idle(2);
        rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
        clear_bank(bk);
      end
      // Same cycle: the read of cycle r and an event in the record in cycle r; the clear carries
      // the number read.
      for (int v = 0; v < 3; v++) begin
        logic [SeqW-1:0] n;
        one_event(s, idscp_pkg::SEV_CORRECTED);
        b.idle(1);
        n  = b.m.seq[bk];
        it = new();
        it.add_event(idscp_pkg::ERR_PORT_DC, s, idscp_pkg::SEV_FATAL);
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS), 1'b0);
        b.step(it);
        b.idle(v);
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS), {8'h0, n, 16'h0801});
        b.idle(2);
        rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
        clear_bank(bk);
      end
      // Events meeting an overflowed record change neither the record nor the number.
      one_event(s, idscp_pkg::SEV_UNCORRECTED);
      one_event(s, idscp_pkg::SEV_CORRECTED);
      for (int i = 0; i < 6; i++) begin
        it = new();
        it.add_event(idscp_pkg::ERR_PORT_ITCM, s, idscp_pkg::SEV_CORRECTED);
        it.add_event(idscp_pkg::ERR_PORT_DTCM1, s, idscp_pkg::SEV_DEFERRED);
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(bk, 0), 1'b0);
        b.step(it);
      end
      b.idle(2);
      clear_bank(bk);
      // More than 256 changes of the record (event written, cleared): the number wraps.
      for (int i = 0; i < 132; i++) begin
        one_event(s, idscp_pkg::err_sev_e'(i % NumSevs));
        b.idle(i % 3);
        clear_bank(bk);
      end
      b.idle(2);
      rd(bank_reg(bk, idscp_regmap_pkg::EMU_B_STATUS));
      clear_bank(bk);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 0);
      rd(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS);
    end
    // EMU_STALE_CLEARS is read only: writes of every master change nothing.
    for (int m = 0; m < 4; m++) begin
      wr(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS, 32'hFFFF_FFFF, 4'hF, master_of(m));
      rd(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS, master_of(m));
    end
    b.idle(4);
  endtask

  // Enables of B_CTRL and the error outputs.
  task phase_enables();
    b.phase = "enables";
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      for (int c = 0; c < 8; c++) begin
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), c);
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_THRESH), 1);
        one_event(5'(src_of_bank[bk]), idscp_pkg::err_sev_e'(c % NumSevs));
        b.idle(5);
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), c ^ 7);
        b.idle(3);
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), c, 4'hE);  // no strobe 0: ignored
        b.idle(2);
        clear_bank(bk);
        wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 0);
        b.idle(3);
      end
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), 1);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_THRESH), 0);
    end
    b.idle(4);
  endtask

  // Injection registers: armed, done, self-clearing, done racing a write.
  task phase_injection();
    b.phase = "injection";
    for (int unsigned k = 0; k < ninj; k++) begin
      inj_wr(k, 32'h3F3F);  // armed, two, bit_a 0x0F, bit_b 0x3F
      inj_rd(k);
      b.idle(2);
      begin
        idscp_emu_item it;
        it = new();
        it.inj_done[k] = 1'b1;  // the array takes the flip
        b.step(it);
      end
      inj_rd(k);
      inj_wr(k, 32'h0005);
      inj_wr(k, 32'h0001, 4'h1, idscp_pkg::RB_MST_CC, 32'(1) << k);  // re-arm wins over done
      inj_rd(k);
      inj_wr(k, 32'h2A00, 4'h2, idscp_pkg::RB_MST_CC, 32'(1) << k);  // byte 1 only: done clears
      inj_rd(k);
      inj_wr(k, 32'h0001, 4'hF, idscp_pkg::RB_MST_EXT);  // error, ignored
      inj_wr(k, 32'h0001, 4'hF, idscp_pkg::RB_MST_DBG);
      inj_wr(k, 32'h0001, 4'hF, idscp_pkg::RB_MST_CMP);
      inj_rd(k, idscp_pkg::RB_MST_EXT);
      inj_wr(k, 32'hFFFF_FFFF);
      inj_rd(k, idscp_pkg::RB_MST_DBG);
      // 7-bit indices: bit_a and bit_b 64, 65 and 127 (bit_a[6] is wdata[8], in byte 1).
      inj_wr(k, inj_word(1'b1, 1'b1, 7'd64, 7'd65));
      inj_rd(k);
      inj_wr(k, inj_word(1'b0, 1'b1, 7'd65, 7'd64));
      inj_rd(k);
      inj_wr(k, inj_word(1'b1, 1'b0, 7'd127, 7'd127));
      inj_rd(k);
      inj_wr(k, inj_word(1'b0, 1'b0, 7'd64, 7'd0), 4'h2);  // byte 1 only: bit_a[6], bit_b
      inj_rd(k);
      inj_wr(k, inj_word(1'b1, 1'b0, 7'd63, 7'd0), 4'h1);  // byte 0 only
      inj_rd(k);
      inj_wr(k, 0);
    end
    b.idle(4);
  endtask

  // One-copy upsets of every register of the upset table (idscp_emu_upset_paths.svh), each
  // copy in turn, one bit, in a cycle without other stimulus (the register is not loaded with a
  // new value), over records in the banks, counts, a threshold, a control and an armed
  // injection register; the bench compares every output with the model in every cycle. Per
  // upset: exactly one voter event on voter_err_o, and the voter bank, emptied before, reads a
  // valid corrected record with source ERR_SRC_EMU_VOTER (the event went through the input
  // register and the bank whose copies may hold the upset). Then upsets under traffic: in the
  // cycle of an event of the same bank, of a write of the same register, and of a read.
  task phase_upset();
    idscp_emu_item it;
    b.phase = "upset";
    for (int unsigned r = 0; r < NumUpsetRegs; r++) begin
      // State for the upset to hit: records of banks 0 and 1 (1 only where it is not the voter
      // bank), counts, threshold and control of bank 1, an armed injection register, a stale
      // clear counted.
      for (int unsigned bk = 0; bk < 2 && bk < nbanks; bk++) begin
        if (bk == voter_bank) continue;
        one_event(5'(src_of_bank[bk]), idscp_pkg::SEV_UNCORRECTED);
        one_event(5'(src_of_bank[bk]), idscp_pkg::SEV_CORRECTED);
      end
      if (nbanks > 1) begin
        wr(bank_reg(1, idscp_regmap_pkg::EMU_B_CE_THRESH), 32'h0000_8001);
        wr(bank_reg(1, idscp_regmap_pkg::EMU_B_CTRL), 32'h5);
      end
      inj_wr(0, inj_word(1'b1, 1'b1, 7'($urandom()), 7'($urandom())));
      status_wr(0, 32'h801, 4'hF, 1'b1);
      for (int unsigned copy = 0; copy < 3; copy++) begin
        int unsigned n0;
        int found;
        clear_bank(voter_bank);
        b.idle(3);
        rd(bank_reg(voter_bank, idscp_regmap_pkg::EMU_B_STATUS));
        n0 = b.n_voter_events;
        it = new();
        it.set_upset(r, copy, $urandom());
        b.step(it);
        chk.hit({"upset_", upset_kind(r)});
        b.idle(UpsetToRecord);
        b.obs_q.delete();
        rd(bank_reg(voter_bank, idscp_regmap_pkg::EMU_B_STATUS));
        b.idle(2);
        chk.check(
            b.n_voter_events - n0 == 1, "upset_voter_once", $sformatf(
            "%s copy %0d: %0d voter events, expected 1", upset_path(r), copy, b.n_voter_events - n0
            ));
        found = 0;
        foreach (b.obs_q[i]) begin
          if (!b.obs_q[i].inj && b.obs_q[i].rsp.rdata[0] &&
              b.obs_q[i].rsp.rdata[idscp_ref_emu::StSrcLo+:5] == 5'(idscp_pkg::ERR_SRC_EMU_VOTER)
              && b.obs_q[i].rsp.rdata[idscp_ref_emu::StSevLo+:2] == 2'(idscp_pkg::SEV_CORRECTED))
            found++;
        end
        chk.check(found == 1, "upset_voter_record", $sformatf(
                  "%s copy %0d: voter bank %0d read back without the voter record %0d",
                  upset_path(
                      r
                  ),
                  copy,
                  voter_bank,
                  UpsetToRecord
                  ));
        // Every register of the hit banks and the injection register read back (compared with
        // the model: nothing lost, invented or changed).
        read_bank(0);
        if (nbanks > 1) read_bank(1);
        read_bank(voter_bank);
        inj_rd(0);
        rd(EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS);
      end
      for (int unsigned bk = 0; bk < nbanks; bk++) clear_bank(bk);
    end
    // Upsets in a cycle that loads the register: an event of bank 0, a count write, a B_CTRL
    // write, an injection write, a read (response registers).
    for (int unsigned rep = 0; rep < 30; rep++) begin
      int unsigned r;
      r  = $urandom_range(NumUpsetRegs - 1);
      it = new();
      it.add_event(idscp_pkg::ERR_PORT_ITCM, 5'(src_of_bank[0]), idscp_pkg::SEV_FATAL,
                   3'($urandom()), $urandom(), 16'($urandom()));
      it.add_event(idscp_pkg::ERR_PORT_DTCM0, 5'(src_of_bank[0]), idscp_pkg::SEV_CORRECTED);
      it.add_event(idscp_pkg::ERR_PORT_SCRUB, 5'(src_of_bank[nbanks-1]), idscp_pkg::SEV_CORRECTED);
      case (rep % 4)
        0:
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(0, idscp_regmap_pkg::EMU_B_CE_COUNT), 1'b1,
                  32'h10);
        1:
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(1 % nbanks, idscp_regmap_pkg::EMU_B_CTRL), 1'b1,
                  32'h3);
        2: it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(0, idscp_regmap_pkg::EMU_B_STATUS), 1'b0);
        default:
        it.set_rb(idscp_pkg::RB_MST_CC, bank_reg(0, idscp_regmap_pkg::EMU_B_STATUS), 1'b1, seq_bits(
                  0, 32'h801));
      endcase
      it.set_inj(idscp_pkg::RB_MST_CC, InjBase, 1'b1, $urandom());
      it.set_upset(r, $urandom_range(2), $urandom());
      b.step(it);
      chk.hit("upset_loaded");
      b.idle(UpsetToRecord + 1);
      read_bank(0);
      read_bank(voter_bank);
      clear_bank(0);
      clear_bank(voter_bank);
    end
    inj_wr(0, 0);
    for (int unsigned bk = 0; bk < nbanks; bk++) begin
      clear_bank(bk);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_COUNT), 0);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CE_THRESH), 0);
      wr(bank_reg(bk, idscp_regmap_pkg::EMU_B_CTRL), 1);
    end
    b.idle(4);
  endtask

  // ------------------------------------------------------------------------------ random
  function idscp_pkg::addr_t rand_emu_addr();
    int unsigned r;
    int unsigned bk;
    r  = $urandom_range(99);
    bk = $urandom_range(nbanks - 1);
    if (r < 80) return bank_reg(bk, 12'(4 * $urandom_range(5)));
    if (r < 85) return EmuBase + idscp_regmap_pkg::EMU_SUMMARY;
    if (r < 88) return EmuBase + idscp_regmap_pkg::EMU_STALE_CLEARS;
    if (r < 94) return EmuBase + 12'($urandom_range(BlockBytes - 1));
    return bank_reg(bk, 12'(4 * $urandom_range(6, 15)));
  endfunction

  function idscp_pkg::word_t rand_wdata(idscp_pkg::addr_t addr);
    case ({
      addr[5:2], 2'b00
    })
      idscp_regmap_pkg::EMU_B_STATUS: begin
        int unsigned bk;
        idscp_pkg::word_t d;
        bk = (addr[11:0] / Stride) % nbanks;
        d  = $urandom_range(3) == 0 ? 32'h801 : $urandom();
        // Mostly the current number (firmware's clear after its read), else a stale one.
        if ($urandom_range(3) != 0) d[SeqLo+:SeqW] = b.m.seq[bk];
        return d;
      end
      idscp_regmap_pkg::EMU_B_CE_COUNT:
      return $urandom_range(1) ? 32'(CountMax - $urandom_range(20)) : $urandom_range(8);
      idscp_regmap_pkg::EMU_B_CE_THRESH: return $urandom_range(12);
      default: return $urandom();
    endcase
  endfunction

  function idscp_pkg::rb_master_e rand_master();
    return $urandom_range(3) != 0 ? idscp_pkg::RB_MST_CC : master_of($urandom_range(1, 3));
  endfunction

  task phase_random();
    int unsigned ev_rate;
    int unsigned rb_rate;
    b.phase = "random";
    for (int unsigned c = 0; c < RandomCycles; c++) begin
      idscp_emu_item it;
      if (c % 2000 == 0) begin
        ev_rate = $urandom_range(1, 60);
        rb_rate = $urandom_range(5, 90);
      end
      it = new();
      if ($urandom_range(99) < ev_rate) begin
        int unsigned n;
        n = $urandom_range(7) == 0 ? $urandom_range(idscp_pkg::NumErrPorts) : $urandom_range(1, 3);
        repeat (n) begin
          it.add_event(idscp_pkg::err_port_e'($urandom_range(idscp_pkg::NumErrPorts - 1)),
                       5'($urandom_range(NumSrcIds - 1)), idscp_pkg::err_sev_e'($urandom_range(2
                       ) == 0 ? $urandom_range(NumSevs - 1) : 0), 3'($urandom()), $urandom(),
                       16'($urandom()));
        end
      end
      if ($urandom_range(99) < rb_rate) begin
        idscp_pkg::addr_t a;
        a = rand_emu_addr();
        it.set_rb(rand_master(), a, $urandom_range(2) == 0, rand_wdata(a), $urandom_range(3
                  ) == 0 ? 4'($urandom()) : 4'hF);
      end
      if ($urandom_range(9) == 0) begin
        it.set_inj(rand_master(), InjBase + 4 * $urandom_range(ninj + 1), $urandom_range(1),
                   $urandom(), $urandom_range(1) ? 4'($urandom()) : 4'hF);
      end
      for (int unsigned k = 0; k < ninj; k++) begin
        if (b.m.inj[k].armed && $urandom_range(15) == 0) it.inj_done[k] = 1'b1;
      end
      if ($urandom_range(UpsetOneIn - 1) == 0) begin
        it.set_upset($urandom_range(NumUpsetRegs - 1), $urandom_range(2), $urandom());
      end
      if ($urandom_range(ResetOneIn - 1) == 0) begin
        b.step(it);
        b.reset($urandom_range(1, 3));
      end else begin
        b.step(it);
      end
    end
    b.idle(6);
  endtask

  virtual task run();
    b.drive_idle();
    b.reset(3);
    phase_reset_values();
    phase_access_map();
    phase_latency();
    phase_same_cycle();
    phase_severity();
    phase_counter();
    phase_clear_race();
    phase_enables();
    phase_injection();
    phase_seq();
    phase_upset();
    phase_random();
    b.phase = "reset_end";
    b.reset(2);
    b.idle(4);
  endtask

  virtual function void report();
    idscp_report::info(name, $sformatf("%0d cycles", b.cycle));
    idscp_report::info(name, $sformatf("%0d upsets, %0d voter events", b.n_upsets, b.n_voter_events
                       ));
    chk.report();
  endfunction

endclass
