// idscp_ref_ctq: transaction-level model of the context transfer queue (CTQ), written from the
// CTQ unit chapter and the CTQ and hart fast-page tables of the register chapter.
// State: the transfer state (IDLE, ACTIVE, DONE, ABORTED), CONFIG, the words of the transfer in
// push order, the words still to be pushed, the number of words each hart has read (broadcast)
// or the words taken from the shared stream, and the hand-over flags. Level, available counts,
// destination and exhausted decisions are derived from these. The waiting fast-page pop (one
// slot) is held by the user, which calls fp_pop() for it in every cycle it waits.
// API, one call per architectural action; the queries read the state of the current cycle:
//   config_write / push / cmd / reg_read / reg_write      control-core register block
//   push_ready()                                           PUSH not held by back-pressure
//   avail(h), dest(h), exhausted(h), peek(h)               per-hart views (hart id h = 1..N)
//   commit_pop(h, abort_now, w)                            hit-path pop (returns taken)
//   fp_decode(req), fp_pop(h, is_new, abort_now, cancel, commit, w)   fast-page pop decision
//   fp_status(h), handover(h), done_irq()
// A cycle-accurate user evaluates in one cycle, in this order: the queries and reads of the
// cycle, the abort of the cycle (is_abort()), whether the hit-path commit takes effect (peek
// avail[0] and no abort), the fast-page pop decision fp_pop() (new or waiting, given that commit
// flag), commit_pop(), then the register write; end_cycle() applies the deferred effects (state
// DONE after the pop that freed the last entry). Cycle-free users call end_cycle() after each
// action.
class idscp_ref_ctq;

  typedef logic [31:0] word_t;

  typedef enum int {
    ST_IDLE,
    ST_ACTIVE,
    ST_DONE,
    ST_ABORTED
  } state_e;

  // Outcome of a fast-page pop decision.
  typedef enum int {
    POP_TAKE,
    POP_ERROR,
    POP_WAIT
  } pop_result_e;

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
  localparam int unsigned StLevelLo = 0;
  localparam int unsigned StBusy = 8;
  localparam int unsigned StDone = 9;
  localparam int unsigned StAborted = 10;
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

  // Statistics.
  int unsigned n_pushes;
  int unsigned n_pops;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
    num_harts = cfg.num_cmp_harts;
    entries = cfg.ctq_entries;
    rd_cnt = new[num_harts];
    ho = new[num_harts];
    reset();
  endfunction

  function void reset();
    state = ST_IDLE;
    config_q = '0;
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

  function bit push_ready();
    return !(state == ST_ACTIVE && to_push > 0 && level() == entries);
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

  // Write of the block; returns the response's error flag. A PUSH must only be applied when
  // push_ready() (the bench holds it otherwise).
  function bit reg_write(word_t addr, logic [3:0] strb, word_t wdata);
    logic [BlockOffW-1:0] off;
    off = {addr[BlockOffW-1:2], 2'b00};
    case (off)
      idscp_regmap_pkg::CTQ_CONFIG: return config_write(strb, wdata);
      idscp_regmap_pkg::CTQ_PUSH: return push(strb, wdata);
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

  function bit push(logic [3:0] strb, word_t wdata);
    word_t w;
    if (state != ST_ACTIVE || to_push == 0) return 1'b1;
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
    if (wdata[CmdAbort]) begin
      clear_transfer();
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

  // Fast-page pop decision of hart h in one cycle (chapter's order of checks). is_new: a newly
  // accepted request (the destination check applies); abort_now: an abort accepted in the cycle;
  // cancel: hart_cancel_i of the hart; commit: a hit-path commit took effect in the cycle.
  // The queries must see the state before the cycle's commit: call it before commit_pop(),
  // with commit given, and the word is taken after the commit (one pop per cycle: never both).
  function pop_result_e fp_pop(int unsigned h, bit is_new, bit abort_now, bit cancel, bit commit,
                               output word_t w);
    w = '0;
    if (state == ST_ABORTED || abort_now) begin
      ho[h-1] = 1'b0;
      return POP_ERROR;
    end
    if (is_new && !dest(h)) return POP_ERROR;
    if (cancel || exhausted(h)) begin
      ho[h-1] = 1'b0;
      return POP_ERROR;
    end
    if (avail(h) >= 1 && !commit) begin
      w = take(h);
      return POP_TAKE;
    end
    return POP_WAIT;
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
