// idscp_rcv_chk: the M-stage checks of a redundant pair's trailing hart (Cfg.rtm). Function: the
// instruction in M is compared with the oldest and the next entry of the load value queue and of
// the store compare queue (record number, kind, operation, address, byte enables, write data,
// CSR address and write, PC and class of a mark, register-write signature) for three
// candidates: the oldest entries at the hart's record count (no W record of the hart in this
// cycle), and at the count plus one the oldest or the next entry (a W record that consumed the
// oldest); the W record selects one at the edge. The checks in the chapter's priority order give
// the flags of the instruction's W cycle (interrupt, fault, substituted rd value, mismatch and
// its kind, consumption, the pair's commit point after or before the record). Also the M
// instruction's register write per candidate entry and the entries' signature forms, for the
// signature candidates (idscp_rcv_sig).
// Timing: combinational from the stage and queue flops and the signature candidates; the late
// select by the W record is the last stage before the caller's flag register.
`include "idscp_assert.svh"

module idscp_rcv_chk (
    // The M-stage instruction of the trailing hart and its record count
    input  idscp_rcv_pkg::rtm_m_t           m_i,
    input  idscp_rcv_pkg::rtm_cnt_t         cnt_i,
    // The trailing hart's W record of this cycle and what it consumes
    input  logic                            w_rec_i,
    input  logic                            w_pop_lvq_i,
    input  logic                            w_pop_scq_i,
    // Oldest and next entries of the queues
    input  logic                            lvq_hv_i,
    input  idscp_rcv_pkg::lvq_ent_t         lvq_head_i,
    input  logic                            lvq_nv_i,
    input  idscp_rcv_pkg::lvq_ent_t         lvq_next_i,
    input  logic                            scq_hv_i,
    input  idscp_rcv_pkg::scq_ent_t         scq_head_i,
    input  logic                            scq_nv_i,
    input  idscp_rcv_pkg::scq_ent_t         scq_next_i,
    // The trailing hart's signatures for the three candidates (idscp_rcv_sig)
    input  idscp_pkg::word_t          [2:0] sig_cand_i,
    // The M instruction's register write per entry ([0] oldest, [1] next) and the entries' forms
    output logic                      [1:0] m_sig_we_o,
    output idscp_pkg::word_t          [1:0] m_sig_data_o,
    output logic                      [1:0] ent_pre_o,
    // Flags of the instruction's W cycle
    output idscp_rcv_pkg::rtm_wflag_t       wflag_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_rcv_pkg::*;

  // Each candidate entry is compared with the M-stage instruction; the trailing hart's W record
  // of this cycle selects the candidate at the edge (the next entry when the record consumes
  // the oldest one, and the record number plus one when there is a record).
  typedef struct packed {
    logic      hit;      // the entry carries the instruction's record number
    lvq_kind_e kind;
    rtm_mark_e mark;
    logic      acc_eq;   // operation, address, size and write data
    logic      addr_eq;
    logic      csr_eq;   // CSR address, and the CSR write and its data
    logic      pc_eq;    // the PC of a mark
    logic      sig_eq;   // the register-write signatures
    logic      pre;      // an interval mark
    logic      cpl;
    word_t     value;
  } lvq_res_t;

  typedef struct packed {
    logic hit;
    logic st_eq;
  } scq_res_t;

  function automatic word_t be_mask(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  function automatic logic op_writes(lsu_op_e op);
    return (op == LSU_STORE) || (op == LSU_SC) || (op == LSU_AMO);
  endfunction

  // m: the M instruction's operation, AMO function, byte enables, address and write data, CSR
  // address, CSR write and its data, PC; sig: the trailing hart's signature for this entry.
  function automatic lvq_res_t lvq_check(
      lvq_ent_t e, logic v, rtm_cnt_t n, lsu_op_e op, amo_op_e amo, logic [3:0] be, addr_t addr,
      word_t wdata, logic [11:0] csr_addr, logic csr_we, word_t csr_wdata, addr_t pc, word_t sig);
    lvq_res_t r;
    logic data_eq;
    data_eq = ((e.wdata ^ wdata) & be_mask(be)) == '0;
    r.hit = v && (e.cnt == n);
    r.kind = e.kind;
    r.mark = e.mark;
    r.addr_eq = (e.addr == addr);
    r.acc_eq = (e.op == op) && (e.amo == amo) && (e.be == be) && r.addr_eq &&
        (!op_writes(op) || data_eq);
    r.csr_eq = (e.addr[11:0] == csr_addr) && (e.csr_we == csr_we) &&
        (!e.csr_we || (e.wdata == csr_wdata));
    r.pc_eq = (e.value == pc);
    r.sig_eq = (e.sig == sig);
    r.pre = (e.kind == LVQ_MARK) && (e.mark == MARK_POINT);
    r.cpl = e.cpl;
    r.value = e.value;
    return r;
  endfunction

  function automatic scq_res_t scq_check(scq_ent_t e, logic v, rtm_cnt_t n, logic [3:0] be,
                                         addr_t addr, word_t wdata);
    scq_res_t r;
    r.hit   = v && (e.cnt == n);
    r.st_eq = (e.addr == addr) && (e.be == be) && (((e.wdata ^ wdata) & be_mask(be)) == '0);
    return r;
  endfunction

  // The M instruction's register write for the signature compare, per candidate entry: none
  // for a trap (an interrupt, a fault, its own exception); the entry's value for an access or
  // a CSR read from the queue, else its result.
  function automatic logic m_writes(lvq_kind_e k, logic rd_we, logic exc);
    return rd_we && !exc && (k != LVQ_IRQ) && (k != LVQ_FAULT);
  endfunction

  function automatic word_t m_value(lvq_kind_e k, word_t value, word_t result);
    return ((k == LVQ_ACCESS) || (k == LVQ_CSR)) ? value : result;
  endfunction

  assign m_sig_we_o[0] = m_writes(lvq_head_i.kind, m_i.rd_we, m_i.exc);
  assign m_sig_we_o[1] = m_writes(lvq_next_i.kind, m_i.rd_we, m_i.exc);
  assign m_sig_data_o[0] = m_value(lvq_head_i.kind, lvq_head_i.value, m_i.result);
  assign m_sig_data_o[1] = m_value(lvq_next_i.kind, lvq_next_i.value, m_i.result);
  assign ent_pre_o[0] = (lvq_head_i.kind == LVQ_MARK) && (lvq_head_i.mark == MARK_POINT);
  assign ent_pre_o[1] = (lvq_next_i.kind == LVQ_MARK) && (lvq_next_i.mark == MARK_POINT);

  rtm_cnt_t cnt_inc;
  lvq_res_t lvq_a0;
  lvq_res_t lvq_a1;
  lvq_res_t lvq_b1;
  scq_res_t scq_a0;
  scq_res_t scq_a1;
  scq_res_t scq_b1;
  lvq_res_t lvq_r;
  scq_res_t scq_r;

  assign cnt_inc = cnt_i + 1'b1;
  assign lvq_a0 = lvq_check(
      lvq_head_i,
      lvq_hv_i,
      cnt_i,
      m_i.op,
      m_i.amo,
      m_i.be,
      m_i.addr,
      m_i.wdata,
      m_i.csr_addr,
      m_i.csr_we,
      m_i.csr_wdata,
      m_i.pc,
      sig_cand_i[0]
  );
  assign lvq_a1 = lvq_check(
      lvq_head_i,
      lvq_hv_i,
      cnt_inc,
      m_i.op,
      m_i.amo,
      m_i.be,
      m_i.addr,
      m_i.wdata,
      m_i.csr_addr,
      m_i.csr_we,
      m_i.csr_wdata,
      m_i.pc,
      sig_cand_i[1]
  );
  assign lvq_b1 = lvq_check(
      lvq_next_i,
      lvq_nv_i,
      cnt_inc,
      m_i.op,
      m_i.amo,
      m_i.be,
      m_i.addr,
      m_i.wdata,
      m_i.csr_addr,
      m_i.csr_we,
      m_i.csr_wdata,
      m_i.pc,
      sig_cand_i[2]
  );
  assign scq_a0 = scq_check(scq_head_i, scq_hv_i, cnt_i, m_i.be, m_i.addr, m_i.wdata);
  assign scq_a1 = scq_check(scq_head_i, scq_hv_i, cnt_inc, m_i.be, m_i.addr, m_i.wdata);
  assign scq_b1 = scq_check(scq_next_i, scq_nv_i, cnt_inc, m_i.be, m_i.addr, m_i.wdata);

  // Late select by the W record of this cycle.
  assign lvq_r = !w_rec_i ? lvq_a0 : (w_pop_lvq_i ? lvq_b1 : lvq_a1);
  assign scq_r = !w_rec_i ? scq_a0 : (w_pop_scq_i ? scq_b1 : scq_a1);

  logic m_norec;
  logic m_acc;
  logic m_st;
  logic m_csr;
  rtm_mark_e m_mark;

  // A divide before its completion has no record (its completion has the number).
  assign m_norec = m_i.is_div && !m_i.cpl;
  assign m_acc   = !m_i.cpl && m_i.is_mem && !m_i.exc;
  assign m_st    = m_acc && (m_i.op == LSU_STORE);
  assign m_csr   = !m_i.cpl && m_i.is_csr && !m_i.exc && rtm_csr_nondet(m_i.csr_addr);

  always_comb begin
    m_mark = MARK_POINT;
    if (m_i.exc) begin
      m_mark = MARK_TRAP;
    end else if (m_i.is_mret) begin
      m_mark = MARK_MRET;
    end else if (m_i.is_csr && m_i.csr_we) begin
      m_mark = MARK_CSR;
    end
  end

  // Checks in the chapter's priority order; the signature compare (kind 6) of a record that
  // consumes an LVQ entry comes last and makes the record a commit point of the pair.
  always_comb begin
    wflag_o = '0;
    wflag_o.value = lvq_r.value;
    wflag_o.cause = lvq_r.value[4:0];
    if (lvq_r.hit && (lvq_r.kind == LVQ_IRQ)) begin
      if (m_i.cpl) begin
        wflag_o.mis  = 1'b1;
        wflag_o.kind = MIS_IRQ;
      end else begin
        wflag_o.irq = 1'b1;
        wflag_o.pop_lvq = 1'b1;
      end
    end else if (m_norec) begin
      wflag_o = '0;
    end else if (m_st && scq_r.hit) begin
      wflag_o.pop_scq = 1'b1;
      wflag_o.mis = !scq_r.st_eq;
      wflag_o.kind = MIS_STORE;
    end else if (m_acc && lvq_r.hit && (lvq_r.kind == LVQ_ACCESS)) begin
      wflag_o.pop_lvq = 1'b1;
      wflag_o.sub = 1'b1;
      wflag_o.perf = lvq_r.cpl;
      wflag_o.mis = !lvq_r.acc_eq;
      wflag_o.kind = MIS_LOAD;
    end else if (m_acc && lvq_r.hit && (lvq_r.kind == LVQ_FAULT)) begin
      wflag_o.pop_lvq = 1'b1;
      wflag_o.fault = 1'b1;
      wflag_o.mis = !lvq_r.addr_eq;
      wflag_o.kind = MIS_LOAD;
    end else if (m_acc) begin
      wflag_o.mis  = 1'b1;
      wflag_o.kind = MIS_ORDER;
    end else if (m_csr && lvq_r.hit && (lvq_r.kind == LVQ_CSR)) begin
      wflag_o.pop_lvq = 1'b1;
      wflag_o.sub = 1'b1;
      wflag_o.csr = 1'b1;
      wflag_o.mis = !lvq_r.csr_eq;
      wflag_o.kind = MIS_CSR;
    end else if (m_csr) begin
      wflag_o.mis  = 1'b1;
      wflag_o.kind = MIS_ORDER;
    end else if (lvq_r.hit && (lvq_r.kind == LVQ_MARK)) begin
      wflag_o.pop_lvq = 1'b1;
      if (!lvq_r.pc_eq || (lvq_r.mark != m_mark)) begin
        wflag_o.mis  = 1'b1;
        wflag_o.kind = MIS_ORDER;
      end else if ((lvq_r.mark == MARK_CSR) && !lvq_r.csr_eq) begin
        wflag_o.mis  = 1'b1;
        wflag_o.kind = MIS_CSR;
      end
    end else if (lvq_r.hit || scq_r.hit) begin
      wflag_o.mis  = 1'b1;
      wflag_o.kind = MIS_ORDER;
    end
    if (wflag_o.pop_lvq && !wflag_o.mis) begin
      if (!lvq_r.sig_eq) begin
        wflag_o.mis  = 1'b1;
        wflag_o.kind = MIS_SIG;
      end else begin
        wflag_o.bnd = !lvq_r.pre;
        wflag_o.pre = lvq_r.pre;
      end
    end
    // A mismatching instruction takes no interrupt from the queue (the mismatch acts instead).
    if (wflag_o.mis) begin
      wflag_o.irq = 1'b0;
    end else begin
      wflag_o.kind = MIS_NONE;
    end
  end

  // A mismatch is no commit point and takes no interrupt; a point lies after or before the
  // record, not both.
  `IDSCP_ASSERT_FINAL(a_mis_alone, !(wflag_o.mis && (wflag_o.bnd || wflag_o.pre || wflag_o.irq)),
                      "a mismatching instruction is a commit point or takes an interrupt")
  `IDSCP_ASSERT_FINAL(a_one_point, !(wflag_o.bnd && wflag_o.pre),
                      "a commit point both after and before the record")

  // The instruction's hart and validity are the caller's (the flags are taken only for the
  // trailing hart's instruction); rd is the signature's.
  logic unused;
  assign unused = ^{m_i.valid, m_i.hidx, m_i.rd};

endmodule
