// idscp_ref_emu: transaction-level model of the error management unit (EMU) and of the error
// injection register block, written from the EMU unit chapter and the register chapter.
// State: per record bank the record (valid, severity, source, hart, address, syndrome, overflow),
// its sequence number, the corrected-event counter, its threshold, the registered
// threshold-reached flag and the bank control; the count of stale clears; one injection control
// per protected array (7-bit bit indices): the seven fixed arrays, the N compute register files
// and, with the recovery unit, the N recovery logs and the N checkpoint files, in that order.
// The model is cycle-free: every call is one architectural step. A cycle-accurate user applies
// the steps in the order of one clock edge of the chapter:
//   thr = thr_compare();                 // threshold compare of the current count (registered)
//   reg_write(...) / inj_done(k) + inj_write(...)   // register writes act first
//   apply_events(ev);                    // intake of the (registered) events of the cycle
//   add_corrected(inc);                  // count increment of the events one cycle older
//   set_thr_flags(thr);
//   commit_seq();                        // one sequence-number bump per changed record
// and delays the inputs and outputs by the chapter's latencies (input register, count stage,
// registered error outputs). A cycle-free user calls apply_events() and count_events() (or
// step_events(), which does both, the threshold update and commit_seq()) per event set, and
// commit_seq() after a B_STATUS write.
// Reads return the state of the current step: reg_read() / inj_read() before the step's updates.
class idscp_ref_emu;

  typedef logic [31:0] word_t;
  typedef idscp_pkg::err_event_t err_event_t;
  typedef idscp_pkg::err_event_t events_t[idscp_pkg::NumErrPorts];

  // Register field positions of the EMU block (register chapter).
  localparam int unsigned StValid = 0;
  localparam int unsigned StSevLo = 1;
  localparam int unsigned StSrcLo = 3;
  localparam int unsigned StHartLo = 8;
  localparam int unsigned StOverflow = 11;
  localparam int unsigned CtrlRecIrq = 0;
  localparam int unsigned CtrlThrIrq = 1;
  localparam int unsigned CtrlUncOut = 2;
  localparam logic [2:0] CtrlReset = 3'b001;
  localparam int unsigned CountW = 16;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam int unsigned SummaryThrLo = 8;
  localparam int unsigned BlockOffW = 12;  // register block: addr[11:0]
  localparam int unsigned InjTwoBit = idscp_regmap_pkg::INJ_TWO;
  localparam int unsigned InjBitALo = 2;
  localparam int unsigned InjBitBLo = 9;
  // Injection bit indices: 7 bits, [8:2] and [15:9] (they reach every stored bit of every array).
  localparam int unsigned InjBitW = 7;
  // Record sequence number: B_STATUS[23:16]; stale-clear count: EMU_STALE_CLEARS.
  localparam int unsigned SeqLo = idscp_regmap_pkg::EMU_SEQ_LO;
  localparam int unsigned SeqW = idscp_regmap_pkg::EMU_SEQ_W;
  localparam int unsigned StaleW = 16;
  localparam logic [StaleW-1:0] StaleMax = '1;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [InjBitW-1:0] bit_idx_t;

  // Injection control of one array as the register chapter gives it.
  typedef struct {
    bit armed;
    bit two;
    bit_idx_t bit_a;
    bit_idx_t bit_b;
  } inj_t;

  typedef struct {
    bit valid;
    idscp_pkg::err_sev_e sev;
    logic [4:0] src;
    logic [2:0] hart;
    word_t addr;
    logic [15:0] syndrome;
    bit overflow;
  } record_t;

  // Kinds of an EMU block offset.
  typedef enum int {
    R_STATUS,
    R_ADDR,
    R_SYNDROME,
    R_CE_COUNT,
    R_CE_THRESH,
    R_CTRL,
    R_SUMMARY,
    R_STALE,
    R_HOLE
  } reg_kind_e;

  idscp_cfg_pkg::cfg_t cfg;
  int unsigned num_banks;
  int unsigned num_inj;

  record_t rec[];
  logic [CountW-1:0] count[];
  logic [CountW-1:0] thresh[];
  bit thr_flag[];
  logic [2:0] ctrl[];
  seq_t seq[];
  bit rec_changed[];  // the record changed in the current step (one bump per step)
  logic [StaleW-1:0] stale_clears;
  inj_t inj[];

  // Statistics of the intake (for coverage reports of the benches).
  int unsigned n_recorded;
  int unsigned n_overwrites;
  int unsigned n_overflows;
  int unsigned n_saturations;
  int unsigned n_stale;
  int unsigned n_seq_wraps;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
    num_banks = cfg.emu_banks;
    num_inj = num_inj_of(cfg);
    rec = new[num_banks];
    count = new[num_banks];
    thresh = new[num_banks];
    thr_flag = new[num_banks];
    ctrl = new[num_banks];
    seq = new[num_banks];
    rec_changed = new[num_banks];
    inj = new[num_inj];
    reset();
  endfunction

  // Reset values of the register chapter.
  function void reset();
    for (int unsigned b = 0; b < num_banks; b++) begin
      rec[b] = '{
          valid: 1'b0,
          sev: idscp_pkg::SEV_CORRECTED,
          src: '0,
          hart: '0,
          addr: '0,
          syndrome: '0,
          overflow: 1'b0
      };
      count[b] = '0;
      thresh[b] = '0;
      thr_flag[b] = 1'b0;
      ctrl[b] = CtrlReset;
      seq[b] = '0;
      rec_changed[b] = 1'b0;
    end
    stale_clears = '0;
    for (int unsigned k = 0; k < num_inj; k++)
    inj[k] = '{armed: 0, two: 0, bit_a: '0, bit_b: '0};
  endfunction

  function int unsigned bank_of(logic [4:0] src);
    return int'(idscp_pkg::emu_bank_of(cfg, idscp_pkg::err_src_e'(src)));
  endfunction

  // ------------------------------------------------------------------------------ intake
  // Intake rule of one cycle: per bank, the winner (highest severity, lowest port on a tie) is
  // written into an empty record or overwrites a valid record of strictly lower severity;
  // overflow is set by an overwrite, by a winner that does not replace a valid record, and by
  // two or more events of the bank.
  function void apply_events(events_t ev);
    for (int unsigned b = 0; b < num_banks; b++) begin
      int n;
      int win;
      n   = 0;
      win = -1;
      for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
        if (ev[p].valid && bank_of(ev[p].src) == b) begin
          n++;
          if (win < 0 || ev[p].sev > ev[win].sev) win = p;
        end
      end
      if (n == 0) continue;
      // A record change (sequence number): an event written (rules 2 and 3) or overflow 0 -> 1.
      if (!rec[b].overflow && (rec[b].valid || n >= 2)) rec_changed[b] = 1'b1;
      if (!rec[b].valid) begin
        write_record(b, ev[win]);
        rec_changed[b] = 1'b1;
        n_recorded++;
      end else if (ev[win].sev > rec[b].sev) begin
        write_record(b, ev[win]);
        rec[b].overflow = 1'b1;
        rec_changed[b]  = 1'b1;
        n_overwrites++;
      end else begin
        rec[b].overflow = 1'b1;
      end
      if (n >= 2) rec[b].overflow = 1'b1;
      if (rec[b].overflow) n_overflows++;
    end
  endfunction

  local function void write_record(int unsigned b, err_event_t e);
    rec[b].valid = 1'b1;
    rec[b].sev = e.sev;
    rec[b].src = e.src;
    rec[b].hart = e.hart;
    rec[b].addr = e.addr;
    rec[b].syndrome = e.syndrome;
  endfunction

  // Number of corrected events of each bank in one cycle's event set.
  function void corrected_per_bank(events_t ev, output int unsigned inc[]);
    inc = new[num_banks];
    for (int unsigned b = 0; b < num_banks; b++) inc[b] = 0;
    for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
      if (ev[p].valid && ev[p].sev == idscp_pkg::SEV_CORRECTED) inc[bank_of(ev[p].src)]++;
    end
  endfunction

  // Adds the corrected events of one step to the counters (one saturating add per bank).
  function void add_corrected(int unsigned inc[]);
    for (int unsigned b = 0; b < num_banks; b++) begin
      int unsigned sum;
      sum = int'(count[b]) + inc[b];
      if (sum > int'(CountMax)) begin
        sum = CountMax;
        n_saturations++;
      end
      count[b] = CountW'(sum);
    end
  endfunction

  function void count_events(events_t ev);
    int unsigned inc[];
    corrected_per_bank(ev, inc);
    add_corrected(inc);
  endfunction

  // Threshold compare of the current counters (the next value of the threshold-reached flags).
  function void thr_compare(output bit thr[]);
    thr = new[num_banks];
    for (int unsigned b = 0; b < num_banks; b++) begin
      thr[b] = (thresh[b] != 0) && (count[b] >= thresh[b]);
    end
  endfunction

  function void set_thr_flags(bit thr[]);
    for (int unsigned b = 0; b < num_banks; b++) thr_flag[b] = thr[b];
  endfunction

  function void update_thresholds();
    bit thr[];
    thr_compare(thr);
    set_thr_flags(thr);
  endfunction

  // End of a step: the sequence number of every bank whose record changed in the step (an event
  // written into the record, overflow set from 0, or a clear of a bit that read 1) is bumped
  // once, modulo 2^8.
  function void commit_seq();
    for (int unsigned b = 0; b < num_banks; b++) begin
      if (rec_changed[b]) begin
        if (seq[b] == '1) n_seq_wraps++;
        seq[b] = seq[b] + 1'b1;
      end
      rec_changed[b] = 1'b0;
    end
  endfunction

  // Cycle-free use: one event set recorded, counted and compared with the thresholds.
  function void step_events(events_t ev);
    apply_events(ev);
    count_events(ev);
    update_thresholds();
    commit_seq();
  endfunction

  // ------------------------------------------------------------------------------ outputs
  // Interrupt level of the current state (irq_o is an OR of flops).
  function bit irq();
    for (int unsigned b = 0; b < num_banks; b++) begin
      if (rec[b].valid && ctrl[b][CtrlRecIrq]) return 1'b1;
      if (thr_flag[b] && ctrl[b][CtrlThrIrq]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Next value of err_uncorrected_o (the output is this level registered).
  function bit uncorrected();
    for (int unsigned b = 0; b < num_banks; b++) begin
      if (rec[b].valid && rec[b].sev >= idscp_pkg::SEV_UNCORRECTED && ctrl[b][CtrlUncOut]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Next value of err_fatal_o (the output is this level registered), independent of B_CTRL.
  function bit fatal();
    for (int unsigned b = 0; b < num_banks; b++) begin
      if (rec[b].valid && rec[b].sev == idscp_pkg::SEV_FATAL) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------ EMU block
  function reg_kind_e decode(word_t addr, output int unsigned bank);
    logic [BlockOffW-1:0] off;
    int unsigned b;
    off  = {addr[BlockOffW-1:2], 2'b00};
    bank = 0;
    if (off == idscp_regmap_pkg::EMU_SUMMARY) return R_SUMMARY;
    if (off == idscp_regmap_pkg::EMU_STALE_CLEARS) return R_STALE;
    if (off >= idscp_regmap_pkg::EMU_SUMMARY) return R_HOLE;
    b = off / idscp_regmap_pkg::EmuBankStride;
    if (b >= num_banks) return R_HOLE;
    bank = b;
    case (off % idscp_regmap_pkg::EmuBankStride)
      idscp_regmap_pkg::EMU_B_STATUS: return R_STATUS;
      idscp_regmap_pkg::EMU_B_ADDR: return R_ADDR;
      idscp_regmap_pkg::EMU_B_SYNDROME: return R_SYNDROME;
      idscp_regmap_pkg::EMU_B_CE_COUNT: return R_CE_COUNT;
      idscp_regmap_pkg::EMU_B_CE_THRESH: return R_CE_THRESH;
      idscp_regmap_pkg::EMU_B_CTRL: return R_CTRL;
      default: return R_HOLE;
    endcase
  endfunction

  function word_t status_word(int unsigned b);
    word_t v;
    v = '0;
    v[StValid] = rec[b].valid;
    v[StSevLo+:2] = rec[b].sev;
    v[StSrcLo+:5] = rec[b].src;
    v[StHartLo+:3] = rec[b].hart;
    v[StOverflow] = rec[b].overflow;
    v[SeqLo+:SeqW] = seq[b];
    return v;
  endfunction

  function word_t summary_word();
    word_t v;
    v = '0;
    for (int unsigned b = 0; b < num_banks; b++) begin
      v[b] = rec[b].valid;
      v[SummaryThrLo+b] = thr_flag[b];
    end
    return v;
  endfunction

  // Read of the EMU block by any master; error for offsets that are not registers.
  function word_t reg_read(idscp_pkg::rb_master_e master, word_t addr, output bit error);
    int unsigned b;
    reg_kind_e   k;
    k = decode(addr, b);
    error = (k == R_HOLE);
    case (k)
      R_STATUS: return status_word(b);
      R_ADDR: return rec[b].addr;
      R_SYNDROME: return word_t'(rec[b].syndrome);
      R_CE_COUNT: return word_t'(count[b]);
      R_CE_THRESH: return word_t'(thresh[b]);
      R_CTRL: return word_t'(ctrl[b]);
      R_SUMMARY: return summary_word();
      R_STALE: return word_t'(stale_clears);
      default: return '0;
    endcase
  endfunction

  // Write of the EMU block; returns the response's error flag. Writes by masters other than the
  // control core, and writes to read-only registers, are ignored without error.
  function bit reg_write(idscp_pkg::rb_master_e master, word_t addr, logic [3:0] strb,
                         word_t wdata);
    int unsigned b;
    reg_kind_e   k;
    k = decode(addr, b);
    if (k == R_HOLE) return 1'b1;
    if (master != idscp_pkg::RB_MST_CC) return 1'b0;
    case (k)
      R_STATUS: begin
        bit clr_valid;
        bit clr_ovf;
        clr_valid = strb[StValid/8] && wdata[StValid];
        clr_ovf   = strb[StOverflow/8] && wdata[StOverflow];
        if (!(clr_valid || clr_ovf)) return 1'b0;
        if (!strb[SeqLo/8] || wdata[SeqLo+:SeqW] != seq[b]) begin
          // Stale: the record changed since the read that gave this number. Nothing is cleared.
          if (stale_clears != StaleMax) stale_clears++;
          n_stale++;
          return 1'b0;
        end
        if ((clr_valid && rec[b].valid) || (clr_ovf && rec[b].overflow)) rec_changed[b] = 1'b1;
        if (clr_valid) rec[b].valid = 1'b0;
        if (clr_ovf) rec[b].overflow = 1'b0;
      end
      R_CE_COUNT: begin
        if (strb[0]) count[b][7:0] = wdata[7:0];
        if (strb[1]) count[b][15:8] = wdata[15:8];
      end
      R_CE_THRESH: begin
        if (strb[0]) thresh[b][7:0] = wdata[7:0];
        if (strb[1]) thresh[b][15:8] = wdata[15:8];
      end
      R_CTRL: begin
        if (strb[0]) ctrl[b] = wdata[2:0];
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------ injection
  // Protected arrays of a configuration (EMU chapter, Registers (error injection block)): K =
  // 7 + N, plus 3N with the recovery unit.
  static function int unsigned num_inj_of(idscp_cfg_pkg::cfg_t c);
    return 7 + c.num_cmp_harts + (c.recovery ? 3 * c.num_cmp_harts : 0);
  endfunction

  // Index k of the recovery log (ckpt = 0) or checkpoint file (ckpt = 1) of compute hart h.
  function int unsigned inj_rcv_index(int unsigned h, bit ckpt);
    return 7 + cfg.num_cmp_harts * (ckpt ? 2 : 1) + h - 1;
  endfunction

  function bit inj_decode(word_t addr, output int unsigned k);
    logic [BlockOffW-1:0] off;
    off = {addr[BlockOffW-1:2], 2'b00};
    k   = off / 4;
    return k < num_inj;
  endfunction

  function word_t inj_word(int unsigned k);
    word_t v;
    v = '0;
    v[idscp_regmap_pkg::INJ_ARMED] = inj[k].armed;
    v[InjTwoBit] = inj[k].two;
    v[InjBitALo+:InjBitW] = inj[k].bit_a;
    v[InjBitBLo+:InjBitW] = inj[k].bit_b;
    return v;
  endfunction

  function word_t inj_read(idscp_pkg::rb_master_e master, word_t addr, output bit error);
    int unsigned k;
    error = !inj_decode(addr, k);
    return error ? '0 : inj_word(k);
  endfunction

  // Write of an injection register; returns the response's error flag (offsets past the last
  // register, and writes by any master but the control core, the private-segment rule).
  // A write in the same step as inj_done() is applied after it (a write of byte 0 wins).
  function bit inj_write(idscp_pkg::rb_master_e master, word_t addr, logic [3:0] strb,
                         word_t wdata);
    int unsigned k;
    if (!inj_decode(addr, k)) return 1'b1;
    if (master != idscp_pkg::RB_MST_CC) return 1'b1;
    // Each bit is written with the strobe of its byte: byte 0 holds armed, two and bit_a[5:0],
    // byte 1 holds bit_a[6] and bit_b.
    for (int unsigned i = 0; i < 16; i++) begin
      if (!strb[i/8]) continue;
      if (i == idscp_regmap_pkg::INJ_ARMED) inj[k].armed = wdata[i];
      else if (i == InjTwoBit) inj[k].two = wdata[i];
      else if (i < InjBitBLo) inj[k].bit_a[i-InjBitALo] = wdata[i];
      else inj[k].bit_b[i-InjBitBLo] = wdata[i];
    end
    return 1'b0;
  endfunction

  // Array k took the flip: armed clears.
  function void inj_done(int unsigned k);
    inj[k].armed = 1'b0;
  endfunction

  function inj_t inj_ctrl(int unsigned k);
    return inj[k];
  endfunction

endclass
