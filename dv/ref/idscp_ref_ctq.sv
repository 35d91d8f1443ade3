// idscp_ref_ctq: transaction-level model of the context transfer queue (CTQ), written from the
// CTQ unit chapter and the CTQ and hart fast-page tables of the register chapter.
// State: the transfer state (IDLE, ACTIVE, DONE, ABORTED), CONFIG, the sticky overflow bit, the
// words of the transfer in push order, the words still to be pushed, the number of words each
// hart has read (broadcast) or the words taken from the shared stream, the hand-over flags, and
// the fast-page responder's waiting-pop slot of every hart (EMPTY, WAIT, ERROR) with the
// round-robin pointer of their answers, and the passed-over flag (a ready slot was passed over
// for an accepted request in the previous cycle: every request is held). Level, available
// counts, destination and exhausted decisions are derived from these.
// API, one call per architectural action; the queries read the state of the current cycle:
//   config_write / push / cmd / reg_read / reg_write      control-core register block
//   full()                                                 level = E (a PUSH is refused)
//   avail(h), dest(h), exhausted(h), peek(h)               per-hart views (hart id h = 1..N)
//   commit_pop(h, abort_now, w)                            hit-path pop (returns taken)
//   fp_ready(h)                                            fp_req_ready_o for a request of h
//   fp_cycle(acc, req, abort_now, cancel, commit, ...)     the fast-page responder in one cycle
//   fp_decode(req), fp_status(h), handover(h), done_irq()
// A cycle-accurate user evaluates in one cycle, in this order: the queries and reads of the
// cycle and full() (the level of the cycle decides a PUSH), the abort of the cycle (is_abort()),
// whether the hit-path commit takes effect (peek avail[0] and no abort), fp_cycle() (given that
// commit flag), commit_pop(), then the register write; end_cycle() applies the deferred effects
// (state DONE after the pop that freed the last entry). Cycle-free users call end_cycle() after
// each action.
class idscp_ref_ctq;

  typedef logic [31:0] word_t;

  typedef enum int {
    ST_IDLE,
    ST_ACTIVE,
    ST_DONE,
    ST_ABORTED
  } state_e;

  // Waiting-pop slot of a hart.
  typedef enum int {
    SLOT_EMPTY,
    SLOT_WAIT,
    SLOT_ERROR
  } slot_e;

  // What the fast-page response register was loaded with in a cycle.
  typedef enum int {
    FPR_NONE,
    FPR_NEW,   // the request accepted in the cycle
    FPR_SLOT   // a waiting slot
  } fp_src_e;

  // Kind of a fast-page request.
  typedef enum int {
    FP_POP,
    FP_STATUS,
    FP_HEARTBEAT,
    FP_ERROR
  } fp_kind_e;

  // Register fields (CTQ register chapter).
  localparam int unsigned CfgMaskLo = 0;
  localparam int unsigned CfgMaskW = 8;
  localparam int unsigned CfgCountLo = 8;
  localparam int unsigned CfgCountW = 16;
  localparam int unsigned CfgBcast = 31;
  localparam word_t CfgStoredMask = 32'h80FF_FFFF;  // [30:24] read as 0
  localparam int unsigned CmdAbort = 0;
  localparam int unsigned CmdAckDone = 1;
  localparam int unsigned CmdClearOverflow = 2;
  localparam int unsigned StLevelLo = 0;
  localparam int unsigned StBusy = 8;
  localparam int unsigned StDone = 9;
  localparam int unsigned StAborted = 10;
  localparam int unsigned StOverflow = 11;
  localparam int unsigned StToPushLo = 16;
  localparam int unsigned FpStDest = 8;
  localparam int unsigned FpStAborted = 9;
  localparam int unsigned BlockOffW = 12;
  localparam int unsigned FpOffW = 11;

  idscp_cfg_pkg::cfg_t cfg;
  int unsigned num_harts;  // compute harts N
  int unsigned entries;  // E

  state_e state;
  word_t config_q;  // CONFIG register
  word_t words[$];  // words of the transfer, in push order
  int unsigned to_push;
  int unsigned rd_cnt[];  // broadcast: words read by hart h (index h - 1)
  int unsigned taken;  // shared stream: words popped
  bit ho[];  // hand-over interrupt level per hart
  bit first_push_done;
  bit overflow;
  slot_e slot[];  // waiting-pop slot per hart (index h - 1)
  int unsigned rr_last;  // hart of the last slot answered (N after reset: hart 1 first)
  bit fp_hold;  // passed-over slot: every fast-page request is held in this cycle
  bit last_push_full;  // the last PUSH was refused because the queue was full

  // Statistics.
  int unsigned n_pushes;
  int unsigned n_pops;
  int unsigned n_refused;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
    num_harts = cfg.num_cmp_harts;
    entries = cfg.ctq_entries;
    rd_cnt = new[num_harts];
    ho = new[num_harts];
    slot = new[num_harts];
    reset();
  endfunction

  function void reset();
    state = ST_IDLE;
    config_q = '0;
    overflow = 1'b0;
    foreach (slot[i]) slot[i] = SLOT_EMPTY;
    rr_last = num_harts;
    fp_hold = 1'b0;
    last_push_full = 1'b0;
    clear_transfer();
  endfunction

  local function void clear_transfer();
    words.delete();
    to_push = 0;
    taken = 0;
    first_push_done = 1'b0;
    foreach (rd_cnt[i]) rd_cnt[i] = 0;
    foreach (ho[i]) ho[i] = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------ views
  function bit bcast();
    return config_q[CfgBcast];
  endfunction

  function logic [CfgMaskW-1:0] mask();
    return config_q[CfgMaskLo+:CfgMaskW];
  endfunction

  function int unsigned word_count();
    return config_q[CfgCountLo+:CfgCountW];
  endfunction

  function bit dest(int unsigned h);
    return (state == ST_ACTIVE || state == ST_DONE) && config_q[CfgMaskLo+h];
  endfunction

  // Occupied entries: broadcast, the words the slowest destination has not read; shared stream,
  // the words pushed and not popped.
  function int unsigned level();
    int unsigned lv;
    if (state != ST_ACTIVE && state != ST_DONE) return 0;
    if (!bcast()) return words.size() - taken;
    lv = 0;
    for (int unsigned h = 1; h <= num_harts; h++) begin
      if (config_q[CfgMaskLo+h] && words.size() - rd_cnt[h-1] > lv) lv = words.size() - rd_cnt[h-1];
    end
    return lv;
  endfunction

  // Words available to hart h (0 when not a destination).
  function int unsigned avail(int unsigned h);
    if (!dest(h)) return 0;
    if (!bcast()) return level();
    return words.size() - rd_cnt[h-1];
  endfunction

  function bit exhausted(int unsigned h);
    return dest(h) && to_push == 0 && avail(h) == 0;
  endfunction

  // Hit-path view of hart h: dest, avail[1:0] and the hart's next two words (words that are not
  // available are not predicted: their data are reported as unknown).
  function void peek(int unsigned h, output bit dst, output logic [1:0] av, output word_t w0,
                     output word_t w1);
    int unsigned a;
    dst = dest(h);
    a = avail(h);
    av[0] = bcast() && state == ST_ACTIVE && dst && a >= 1;
    av[1] = bcast() && state == ST_ACTIVE && dst && a >= 2;
    w0 = 'x;
    w1 = 'x;
    if (av[0]) w0 = words[rd_cnt[h-1]];
    if (av[1]) w1 = words[rd_cnt[h-1]+1];
  endfunction

  // The queue is full: a PUSH of this cycle (words still to be pushed > 0) is refused.
  function bit full();
    return state == ST_ACTIVE && level() == entries;
  endfunction

  function bit handover(int unsigned h);
    return ho[h-1];
  endfunction

  function bit done_irq();
    return state == ST_DONE;
  endfunction

  function word_t status_word();
    word_t v;
    v = '0;
    v[StLevelLo+:8] = 8'(level());
    v[StBusy] = state == ST_ACTIVE;
    v[StDone] = state == ST_DONE;
    v[StAborted] = state == ST_ABORTED;
    v[StOverflow] = overflow;
    v[StToPushLo+:16] = 16'(to_push);
    return v;
  endfunction

  // ------------------------------------------------------------------------------ register block
  // Read of the block: rdata and error (offsets that are not registers).
  function word_t reg_read(word_t addr, output bit error);
    logic [BlockOffW-1:0] off;
    off   = {addr[BlockOffW-1:2], 2'b00};
    error = 1'b0;
    case (off)
      idscp_regmap_pkg::CTQ_CONFIG: return config_q;
      idscp_regmap_pkg::CTQ_PUSH: return '0;
      idscp_regmap_pkg::CTQ_CMD: return '0;
      idscp_regmap_pkg::CTQ_STATUS: return status_word();
      default: begin
        error = 1'b1;
        return '0;
      end
    endcase
  endfunction

  // True when the write is an accepted abort (CMD bit 0 with strobe 0).
  function bit is_abort(word_t addr, logic [3:0] strb, word_t wdata);
    return {addr[BlockOffW-1:2], 2'b00} == idscp_regmap_pkg::CTQ_CMD && strb[0] && wdata[CmdAbort];
  endfunction

  // Write of the block; returns the response's error flag. full_now: full() of the cycle, taken
  // before the cycle's pops (the level of cycle t decides a PUSH).
  function bit reg_write(word_t addr, logic [3:0] strb, word_t wdata, bit full_now);
    logic [BlockOffW-1:0] off;
    off = {addr[BlockOffW-1:2], 2'b00};
    case (off)
      idscp_regmap_pkg::CTQ_CONFIG: return config_write(strb, wdata);
      idscp_regmap_pkg::CTQ_PUSH: return push(strb, wdata, full_now);
      idscp_regmap_pkg::CTQ_CMD: begin
        cmd(strb, wdata);
        return 1'b0;
      end
      idscp_regmap_pkg::CTQ_STATUS: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function bit config_write(logic [3:0] strb, word_t wdata);
    word_t merged;
    logic [CfgMaskW-1:0] m;
    logic [CfgMaskW-1:0] legal;
    for (int i = 0; i < 4; i++) merged[8*i+:8] = strb[i] ? wdata[8*i+:8] : config_q[8*i+:8];
    m = merged[CfgMaskLo+:CfgMaskW];
    legal = CfgMaskW'(((1 << num_harts) - 1) << 1);
    if (state == ST_ACTIVE || m == '0 || (m & ~legal) != '0) return 1'b1;
    config_q = merged & CfgStoredMask;
    clear_transfer();
    to_push = word_count();
    state   = to_push > 0 ? ST_ACTIVE : ST_DONE;
    return 1'b0;
  endfunction

  // A PUSH: error past the word count or outside ACTIVE; error, not queued and overflow set on
  // a full queue (full_now: the level of the cycle is E).
  function bit push(logic [3:0] strb, word_t wdata, bit full_now);
    word_t w;
    last_push_full = 1'b0;
    if (state != ST_ACTIVE || to_push == 0) return 1'b1;
    if (full_now) begin
      overflow = 1'b1;
      last_push_full = 1'b1;
      n_refused++;
      return 1'b1;
    end
    for (int i = 0; i < 4; i++) w[8*i+:8] = strb[i] ? wdata[8*i+:8] : 8'h00;
    words.push_back(w);
    to_push--;
    n_pushes++;
    if (!first_push_done) begin
      first_push_done = 1'b1;
      for (int unsigned h = 1; h <= num_harts; h++) if (config_q[CfgMaskLo+h]) ho[h-1] = 1'b1;
    end
    return 1'b0;
  endfunction

  function void cmd(logic [3:0] strb, word_t wdata);
    if (!strb[0]) return;
    if (wdata[CmdClearOverflow]) overflow = 1'b0;
    if (wdata[CmdAbort]) begin
      clear_transfer();
      overflow = 1'b0;
      state = ST_ABORTED;
    end else if (wdata[CmdAckDone] && state == ST_DONE) begin
      state = ST_IDLE;
    end
  endfunction

  // ------------------------------------------------------------------------------ pops
  local function word_t take(int unsigned h);
    word_t w;
    if (bcast()) begin
      w = words[rd_cnt[h-1]];
      rd_cnt[h-1]++;
    end else begin
      w = words[taken];
      taken++;
    end
    ho[h-1] = 1'b0;
    n_pops++;
    return w;
  endfunction

  // Hit-path commit of hart h; abort_now: an abort is accepted in the same cycle. Returns whether
  // the commit took effect (peek avail[0] of the cycle and no abort).
  function bit commit_pop(int unsigned h, bit abort_now, output word_t w);
    bit dst;
    logic [1:0] av;
    word_t w0;
    word_t w1;
    peek(h, dst, av, w0, w1);
    w = 'x;
    if (!av[0] || abort_now) return 1'b0;
    w = take(h);
    return 1'b1;
  endfunction

  // Pop error of hart h in the cycle (chapter's list): ABORTED or an abort accepted in the cycle,
  // not a destination, hart_cancel_i, exhausted.
  function bit pop_error(int unsigned h, bit abort_now, bit cancel);
    return state == ST_ABORTED || abort_now || !dest(h) || cancel || exhausted(h);
  endfunction

  // fp_req_ready_o for a request of hart h: 0 exactly when h is a compute hart whose slot is not
  // EMPTY, or, for every hart (0 and above N included), in the cycle after a ready slot was
  // passed over.
  function bit fp_ready(int unsigned h);
    if (fp_hold) return 1'b0;
    if (h < 1 || h > num_harts) return 1'b1;
    return slot[h-1] == SLOT_EMPTY;
  endfunction

  function bit any_waiting();
    foreach (slot[i]) if (slot[i] != SLOT_EMPTY) return 1'b1;
    return 1'b0;
  endfunction

  // The fast-page responder in one cycle, on the state of the cycle (before the hit-path commit
  // and the register write). acc/req: the request accepted in the cycle; abort_now: an abort
  // accepted in the cycle; cancel: hart_cancel_i (bit h - 1); commit: a hit-path commit takes
  // effect in the cycle. Returns whether the response register is loaded (response in the next
  // cycle) with rsp; hb: the heartbeat pulses of the next cycle; src and src_hart: what was
  // answered; n_ready: ready slots of the cycle; waited: the request accepted in the cycle
  // waits in its slot. A ready slot passed over for the accepted request holds every request in
  // the next cycle (fp_ready() is 0 then), in which a ready slot is answered; fp_cycle() of a held
  // cycle is called with acc = 0.
  function bit fp_cycle(bit acc, idscp_pkg::rb_req_t req, bit abort_now, logic [7:0] cancel,
                        bit commit, output idscp_pkg::fp_rsp_t rsp, output logic [7:0] hb,
                        output fp_src_e src, output int unsigned src_hart,
                        output int unsigned n_ready, output bit waited);
    bit err_now[];
    bit err_ready[];
    bit word_ready[];
    bit any_ready;
    bit loaded;
    int unsigned new_wait;
    err_now = new[num_harts];
    err_ready = new[num_harts];
    word_ready = new[num_harts];
    rsp = '0;
    hb = '0;
    src = FPR_NONE;
    src_hart = 0;
    n_ready = 0;
    waited = 1'b0;
    loaded = 1'b0;
    new_wait = 0;
    any_ready = 1'b0;
    // Ready slots of the cycle.
    for (int unsigned h = 1; h <= num_harts; h++) begin
      err_now[h-1] = pop_error(h, abort_now, cancel[h-1]);
      err_ready[h-1] = slot[h-1] == SLOT_ERROR || (slot[h-1] == SLOT_WAIT && err_now[h-1]);
      word_ready[h-1] = slot[h-1] == SLOT_WAIT && !err_now[h-1] && avail(h) >= 1 && !commit;
      if (err_ready[h-1] || word_ready[h-1]) begin
        any_ready = 1'b1;
        n_ready++;
      end
    end
    // The request accepted in the cycle.
    if (acc) begin
      int unsigned h;
      h = req.hart;
      case (fp_decode(
          req
      ))
        FP_POP: begin
          if (pop_error(h, abort_now, cancel[h-1])) begin
            rsp = '{hart: req.hart, rdata: '0, error: 1'b1};
            ho[h-1] = 1'b0;
            loaded = 1'b1;
          end else if (avail(h) >= 1 && !commit && !any_ready) begin
            rsp = '{hart: req.hart, rdata: take(h), error: 1'b0};
            loaded = 1'b1;
          end else begin
            new_wait = h;
            waited   = 1'b1;
          end
        end
        FP_STATUS: begin
          rsp = '{hart: req.hart, rdata: fp_status(h), error: 1'b0};
          loaded = 1'b1;
        end
        FP_HEARTBEAT: begin
          rsp = '{hart: req.hart, rdata: '0, error: 1'b0};
          hb[h-1] = 1'b1;
          loaded = 1'b1;
        end
        default: begin
          rsp = '{hart: req.hart, rdata: '0, error: 1'b1};
          loaded = 1'b1;
        end
      endcase
      if (loaded) begin
        src = FPR_NEW;
        src_hart = h;
      end
    end
    // Otherwise one ready slot, in round-robin order from the hart after the last one answered.
    if (!loaded && any_ready) begin
      for (int unsigned k = 1; k <= num_harts; k++) begin
        int unsigned h;
        h = (rr_last + k - 1) % num_harts + 1;
        if (!err_ready[h-1] && !word_ready[h-1]) continue;
        if (err_ready[h-1]) begin
          rsp = '{hart: idscp_pkg::hart_id_t'(h), rdata: '0, error: 1'b1};
          ho[h-1] = 1'b0;
        end else begin
          rsp = '{hart: idscp_pkg::hart_id_t'(h), rdata: take(h), error: 1'b0};
        end
        slot[h-1] = SLOT_EMPTY;
        rr_last = h;
        loaded = 1'b1;
        src = FPR_SLOT;
        src_hart = h;
        break;
      end
    end
    // A waiting slot with a pop error that was not answered keeps its error.
    for (int unsigned h = 1; h <= num_harts; h++) begin
      if (slot[h-1] == SLOT_WAIT && err_now[h-1] && !(src == FPR_SLOT && src_hart == h)) begin
        slot[h-1] = SLOT_ERROR;
      end
    end
    if (new_wait != 0) slot[new_wait-1] = SLOT_WAIT;
    // Passed-over slot: a slot was ready and the accepted request took the response register.
    fp_hold = any_ready && src == FPR_NEW;
    return loaded;
  endfunction

  // Decode of a fast-page request: any master but a compute hart, hart 0 or a hart above N, an
  // offset that is not a fast-page register, or the wrong direction is an error without effect.
  function fp_kind_e fp_decode(idscp_pkg::rb_req_t req);
    logic [FpOffW-1:0] off;
    off = {req.addr[FpOffW-1:2], 2'b00};
    if (req.master != idscp_pkg::RB_MST_CMP || req.hart == 0 || req.hart > num_harts) begin
      return FP_ERROR;
    end
    if (off == idscp_regmap_pkg::FP_CTQ_POP && !req.write) return FP_POP;
    if (off == idscp_regmap_pkg::FP_CTQ_STATUS && !req.write) return FP_STATUS;
    if (off == idscp_regmap_pkg::FP_HEARTBEAT && req.write) return FP_HEARTBEAT;
    return FP_ERROR;
  endfunction

  // CTQ_STATUS read of hart h.
  function word_t fp_status(int unsigned h);
    word_t v;
    v = '0;
    v[7:0] = 8'(avail(h));
    v[FpStDest] = dest(h);
    v[FpStAborted] = state == ST_ABORTED;
    return v;
  endfunction

  // End of a cycle: the pop that freed the last entry makes the transfer DONE (hand-over
  // interrupts fall).
  function void end_cycle();
    if (state == ST_ACTIVE && to_push == 0 && level() == 0) begin
      state = ST_DONE;
      foreach (ho[i]) ho[i] = 1'b0;
    end
  endfunction

endclass
