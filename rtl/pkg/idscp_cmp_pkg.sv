// idscp_cmp_pkg: interfaces inside the compute core.
// Front end <-> pipeline (fetch-buffer heads, redirects, predictor updates), front end <->
// instruction cache, and pipeline <-> load-store unit. Pipeline stages: F1 F2 D X M W.
//
// Load-store unit timing (fixed, the pipeline never stalls X, M or W):
//   cycle t   (X): lsu_req valid with the computed address; the LSU accepts when lsu_req_ready.
//   cycle t+1 (M): the LSU looks up tags, TCM arbitration, store-buffer forwarding.
//   cycle t+2 (W): lsu_rsp valid for that request: DONE with load data, PARKED, or FAULT.
//   cycle t+2 (W): the pipeline answers every lsu_rsp in the same cycle with lsu_commit: commit
//                  (the instruction retires or waits parked) or kill (flushed or trapped).
//   lsu_flush[h] in cycle t: requests of hart h accepted in cycles t-1 and t will be answered
//                  with commit = 0; the LSU may cancel them and may omit their responses.
//   A request not accepted (lsu_req_ready low) is not held: the pipeline replays it later.
// Stores, AMOs, SC, device and fast-page accesses take effect only after commit. A PARKED
// request completes later through lsu_cpl (valid/ready), which carries load data or a fault.
package idscp_cmp_pkg;

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cfg_pkg::MaxGshareEntries;
  import idscp_cfg_pkg::MaxRasEntries;

  localparam int unsigned GhrW = $clog2(MaxGshareEntries);  // global history bits per hart
  localparam int unsigned RasPtrW = $clog2(MaxRasEntries);

  // ------------------------------- front end -> pipeline ---------------------------------------
  typedef enum logic [2:0] {
    CF_NONE   = 3'd0,
    CF_BRANCH = 3'd1,  // conditional branch
    CF_JAL    = 3'd2,  // direct jump without link
    CF_JALR   = 3'd3,  // indirect jump without link
    CF_CALL   = 3'd4,  // JAL or JALR with rd = x1/x5: pushes the return stack
    CF_RET    = 3'd5   // JALR rs1 = x1/x5, rd = x0: pops the return stack
  } cf_kind_e;

  // Predecoded fields of an instruction: those that issue select and the hazard check in D take,
  // equal to the compute pipeline decoder's. A source is used (rs1_en, rs2_en) only when it is
  // not x0 and the instruction is legal; a register number is meaningful only when used.
  typedef struct packed {
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic       rs1_en;
    logic       rs2_en;
    logic       is_mem;  // load, store, AMO, LR, SC, FENCE, FENCE.I, cache-block operation
    logic       is_csr;  // CSRRW, CSRRS, CSRRC and their immediate forms
    logic       is_div;  // DIV, DIVU, REM, REMU
  } cmp_pd_t;

  // Head of one hart's instruction queue, as presented to issue select in D.
  typedef struct packed {
    addr_t              pc;
    word_t              insn;         // 32-bit instruction, or a compressed one in bits [15:0]
    logic               compressed;
    logic               pred_taken;   // front end redirected fetch after this instruction
    addr_t              pred_target;
    logic [GhrW-1:0]    ghr;          // hart's global history before this instruction's prediction
    logic [RasPtrW-1:0] ras_ptr;      // hart's return-stack pointer before this instruction
    logic               fetch_error;  // instruction access fault (bus error, denied, poisoned ITCM)
    logic               fault_hi;     // fetch_error of the second half of a 32-bit instruction only
    cmp_pd_t            pd;           // predecoded issue and hazard fields, from flops
  } fe_insn_t;

  // ------------------------------- pipeline -> front end ---------------------------------------
  // Redirect of one hart: mispredict resolved in X, or trap, mret, FENCE.I, restart at W.
  // The front end drops every fetched instruction of that hart and fetches from pc.
  typedef struct packed {
    logic valid;
    hart_id_t hart;
    addr_t pc;
  } fe_redirect_t;

  // Predictor update from resolution in X (every control-flow instruction). On a mispredict the
  // front end restores the hart's history to {ghr, taken} and its return-stack pointer from
  // ras_ptr adjusted by the instruction's own push or pop.
  // The pipeline also sends an update (kind CF_NONE, mispredict = 1) for a non-control-flow
  // instruction delivered with pred_taken = 1; the front end removes the BTB entry.
  typedef struct packed {
    logic valid;
    hart_id_t hart;
    addr_t pc;
    logic compressed;
    cf_kind_e kind;
    logic taken;
    addr_t target;
    logic mispredict;
    logic [GhrW-1:0] ghr;
    logic [RasPtrW-1:0] ras_ptr;
  } fe_update_t;

  // ------------------------------- front end <-> instruction cache -----------------------------
  // F1: the front end presents a fetch-block address (8-byte aligned) of a cacheable external
  // segment. F2 (next cycle): the cache answers hit with the block, or miss. On a miss the cache
  // starts (or joins) a refill and raises refill_done for the hart when the line is valid; the
  // front end refetches then. Parity errors invalidate the line and answer as a miss.
  typedef struct packed {
    hart_id_t hart;
    addr_t addr;
    epoch_t epoch;
  } ic_req_t;

  typedef struct packed {
    logic   hit;
    dword_t data;
    logic   error;  // refill completed with a bus error: instruction access fault
  } ic_rsp_t;

  // ------------------------------- pipeline <-> load-store unit --------------------------------
  typedef enum logic [3:0] {
    LSU_LOAD      = 4'd0,
    LSU_STORE     = 4'd1,
    LSU_AMO       = 4'd2,
    LSU_LR        = 4'd3,
    LSU_SC        = 4'd4,
    LSU_FENCE     = 4'd5,  // completes when the hart's stores are acknowledged
    LSU_FENCE_I   = 4'd6,  // FENCE and I-cache invalidation
    LSU_CBO_CLEAN = 4'd7,  // Zicbom cache-block operations (Cfg.wb_dcache): write back
    LSU_CBO_FLUSH = 4'd8,  // write back and invalidate
    LSU_CBO_INVAL = 4'd9   // invalidate
  } lsu_op_e;

  typedef struct packed {
    hart_id_t   hart;
    lsu_op_e    op;
    logic [1:0] size;         // log2 of bytes
    logic       is_unsigned;  // zero-extend a narrow load
    addr_t      addr;
    word_t      wdata;        // store data aligned to bit 0
    amo_op_e    amo;
  } lsu_req_t;

  typedef enum logic [1:0] {
    LSU_DONE   = 2'd0,  // finished; load data valid
    LSU_PARKED = 2'd1,  // completes later through lsu_cpl (after commit if required)
    LSU_FAULT  = 2'd2   // precise exception with cause
  } lsu_status_e;

  typedef struct packed {
    hart_id_t                    hart;
    lsu_status_e                 status;
    word_t                       rdata;   // aligned and extended load data
    idscp_riscv_pkg::exc_cause_e cause;
  } lsu_rsp_t;

  typedef struct packed {
    hart_id_t hart;
    logic     commit;  // 1: retire (or wait parked), 0: discard
  } lsu_commit_t;

  typedef struct packed {
    hart_id_t hart;
    logic fault;
    idscp_riscv_pkg::exc_cause_e cause;
    word_t rdata;  // load, LR, AMO old value; SC result (0 success, 1 failure)
  } lsu_cpl_t;

  // ------------------------------- performance monitors (Cfg.zihpm) ---------------------------
  // Event numbers of the EVENT field of mhpmevent3..10 (compute pipeline chapter, section
  // Performance monitors); 0 and 13..15 count nothing.
  typedef enum logic [3:0] {
    HPM_EV_NONE       = 4'd0,
    HPM_EV_IC_ACCESS  = 4'd1,
    HPM_EV_IC_MISS    = 4'd2,
    HPM_EV_DC_ACCESS  = 4'd3,
    HPM_EV_DC_MISS    = 4'd4,
    HPM_EV_MSHR_FULL  = 4'd5,
    HPM_EV_SB_FULL    = 4'd6,
    HPM_EV_MISPREDICT = 4'd7,
    HPM_EV_FB_EMPTY   = 4'd8,
    HPM_EV_HAZARD     = 4'd9,
    HPM_EV_TCM_LOSS   = 4'd10,
    HPM_EV_FP_WAIT    = 4'd11,
    HPM_EV_CORRECTED  = 4'd12
  } hpm_event_e;

  localparam int unsigned HpmEventW = 4;
  localparam int unsigned HpmIncW = 3;  // events of one kind in one cycle: 0 .. 6
  localparam int unsigned HpmFirst = 3;  // mhpmcounter3 is the first programmable counter
  localparam int unsigned HpmCounters = 8;  // mhpmcounter3 .. mhpmcounter10
  localparam int unsigned HpmCorrSrcs = 7;  // error ports whose corrected events are counted

  // Event taps of one hart, registered at the unit that detects them.
  typedef struct packed {
    logic ic_access;  // I-cache lookup answered in F2 for a live fetch
    logic ic_miss;    // that lookup missed
    logic fb_empty;   // fetch enabled, no head instruction
  } fe_hpm_t;

  typedef struct packed {
    logic access;             // committed cacheable load answered in W
    logic         miss;       // that load parks for a line fill
    logic         mshr_wait;  // the hart's parked load waits for a free MSHR
  } dc_hpm_t;

  // Events of one hart from units outside its core (TCM subsystem, context queue, error ports).
  typedef struct packed {
    logic               tcm_fetch_loss;
    logic               tcm_data_loss;
    logic               fp_wait;
    logic [HpmIncW-1:0] corrected;
  } hpm_ext_t;

  // Every event of one hart in one cycle, aligned at the counter module's input.
  typedef struct packed {
    logic               ic_access;
    logic               ic_miss;
    logic               dc_access;
    logic               dc_miss;
    logic               mshr_full;
    logic               sb_full;
    logic               mispredict;
    logic               fb_empty;
    logic               hazard;
    logic [1:0]         tcm_loss;
    logic               fp_wait;
    logic [HpmIncW-1:0] corrected;
  } hpm_ev_t;

  // The number of events of kind sel in one cycle.
  function automatic logic [HpmIncW-1:0] hpm_ev_count(hpm_ev_t ev, logic [HpmEventW-1:0] sel);
    unique case (sel)
      HPM_EV_IC_ACCESS:  return HpmIncW'(ev.ic_access);
      HPM_EV_IC_MISS:    return HpmIncW'(ev.ic_miss);
      HPM_EV_DC_ACCESS:  return HpmIncW'(ev.dc_access);
      HPM_EV_DC_MISS:    return HpmIncW'(ev.dc_miss);
      HPM_EV_MSHR_FULL:  return HpmIncW'(ev.mshr_full);
      HPM_EV_SB_FULL:    return HpmIncW'(ev.sb_full);
      HPM_EV_MISPREDICT: return HpmIncW'(ev.mispredict);
      HPM_EV_FB_EMPTY:   return HpmIncW'(ev.fb_empty);
      HPM_EV_HAZARD:     return HpmIncW'(ev.hazard);
      HPM_EV_TCM_LOSS:   return HpmIncW'(ev.tcm_loss);
      HPM_EV_FP_WAIT:    return HpmIncW'(ev.fp_wait);
      HPM_EV_CORRECTED:  return ev.corrected;
      default:           return '0;
    endcase
  endfunction

  // Corrected-severity events of one hart among the counted error ports (one event per port).
  function automatic logic [HpmIncW-1:0] hpm_corrected(err_event_t [HpmCorrSrcs-1:0] ev,
                                                       hart_id_t hart);
    logic [HpmIncW-1:0] n;
    n = '0;
    for (int unsigned i = 0; i < HpmCorrSrcs; i++) begin
      n = n + HpmIncW'(ev[i].valid && (ev[i].sev == SEV_CORRECTED) && (ev[i].hart == hart));
    end
    return n;
  endfunction

  // Register index of the performance-monitor state: the word index (offset / 4) of a compute
  // hart's window in the compute-core register block. Counter K has the indices
  // HpmIdxCounter + 2 (K - 3) (low half) and + 1 (high half); event register K likewise.
  localparam int unsigned HpmIdxW = 6;
  localparam logic [HpmIdxW-1:0] HpmIdxMcycle = 6'd0;
  localparam logic [HpmIdxW-1:0] HpmIdxMcycleH = 6'd1;
  localparam logic [HpmIdxW-1:0] HpmIdxMinstret = 6'd2;
  localparam logic [HpmIdxW-1:0] HpmIdxMinstretH = 6'd3;
  localparam logic [HpmIdxW-1:0] HpmIdxInhibit = 6'd4;
  localparam logic [HpmIdxW-1:0] HpmIdxOverflow = 6'd5;  // window only, read only
  localparam logic [HpmIdxW-1:0] HpmIdxCounter = 6'd8;
  localparam logic [HpmIdxW-1:0] HpmIdxEvent = 6'd24;
  localparam logic [HpmIdxW-1:0] HpmIdxLast = 6'd39;

  // Fields of mcountinhibit, mhpmeventKh and the window's OVERFLOW register.
  localparam int unsigned HpmInhCy = 0;
  localparam int unsigned HpmInhIr = 2;
  localparam int unsigned HpmEvhOf = 31;
  localparam int unsigned HpmEvhMinh = 30;
  localparam int unsigned HpmEvhUinh = 28;
  localparam int unsigned HpmOvfLcof = 13;

  // CSR address decode of the performance-monitor CSRs: known (the address exists), zero (a
  // read-only-zero counter or event register, K = 11..31), view (a read-only user view, cycle,
  // instret and hpmcounterK), and the register index of the others.
  typedef struct packed {
    logic               known;
    logic               zero;
    logic               view;
    logic [HpmIdxW-1:0] idx;
  } hpm_csr_t;

  localparam logic [6:0] HpmBankEvent = 7'h19;  // 0x320 .. 0x33F
  localparam logic [6:0] HpmBankEventH = 7'h39;  // 0x720 .. 0x73F
  localparam logic [6:0] HpmBankCounter = 7'h58;  // 0xB00 .. 0xB1F
  localparam logic [6:0] HpmBankCounterH = 7'h5C;  // 0xB80 .. 0xB9F
  localparam logic [6:0] HpmBankView = 7'h60;  // 0xC00 .. 0xC1F
  localparam logic [6:0] HpmBankViewH = 7'h64;  // 0xC80 .. 0xC9F

  function automatic hpm_csr_t hpm_csr_decode(logic [11:0] addr);
    hpm_csr_t d;
    logic [4:0] k;
    logic hi;
    logic counter_bank;
    logic event_bank;
    logic programmable;
    logic [HpmIdxW-1:0] pair;
    d = '0;
    k = addr[4:0];
    hi = (addr[11:5] == HpmBankCounterH) || (addr[11:5] == HpmBankViewH) ||
         (addr[11:5] == HpmBankEventH);
    counter_bank = (addr[11:5] == HpmBankCounter) || (addr[11:5] == HpmBankCounterH) ||
                   (addr[11:5] == HpmBankView) || (addr[11:5] == HpmBankViewH);
    event_bank = (addr[11:5] == HpmBankEvent) || (addr[11:5] == HpmBankEventH);
    programmable = (k >= 5'(HpmFirst)) && (k < 5'(HpmFirst + HpmCounters));
    pair = HpmIdxW'({k - 5'(HpmFirst), hi});
    d.view = (addr[11:5] == HpmBankView) || (addr[11:5] == HpmBankViewH);
    if (counter_bank) begin
      if (k == 5'd0) begin
        d.known = 1'b1;
        d.idx   = hi ? HpmIdxMcycleH : HpmIdxMcycle;
      end else if (k == 5'd2) begin
        d.known = 1'b1;
        d.idx   = hi ? HpmIdxMinstretH : HpmIdxMinstret;
      end else if (k >= 5'(HpmFirst)) begin
        d.known = 1'b1;
        d.zero  = !programmable;
        d.idx   = HpmIdxCounter + pair;
      end
    end else if (event_bank) begin
      if ((k == 5'd0) && !hi) begin
        d.known = 1'b1;
        d.idx   = HpmIdxInhibit;
      end else if (k >= 5'(HpmFirst)) begin
        d.known = 1'b1;
        d.zero  = !programmable;
        d.idx   = HpmIdxEvent + pair;
      end
    end
    return d;
  endfunction

  // ------------------------------- store buffer <-> recovery unit (Cfg.recovery) ---------------
  // A committed store of a hart whose stores are held, as the store buffer would enter it, and a
  // released store entering the store buffer in program order.
  typedef struct packed {
    hart_id_t   hart;
    epoch_t     epoch;
    addr_t      addr;
    logic [1:0] size;
    word_t      wdata;      // aligned to bit 0
    logic       to_tcm;
    logic       device;
    logic       cacheable;
    logic       wb;         // write-back segment (Cfg.wb_dcache; else 0)
  } rcv_st_t;

  // M-stage load lookup of the held stores of the load's hart.
  typedef struct packed {
    hart_id_t         hart;
    logic [AddrW-1:3] dword;
    logic [7:0]       be;
  } rcv_ld_t;

  // ------------------------------- fetch-buffer predecode --------------------------------------
  // The front end predecodes every halfword of a fetch block as it writes the block, from that
  // halfword alone, in each of the three roles that a halfword can take in an instruction; the
  // fetch buffer joins the roles of the head's halfwords into the head's cmp_pd_t
  // (cmp_pd_join), so that issue select and the hazard check in D take their fields from flops
  // through the head multiplexer and a few gates, not through the RVC expander and the decoder.
  // The legality rules restated here are the compute pipeline decoder's (compute pipeline
  // chapter; the pipeline asserts that the two agree on every head).

  // Encodings of the bit-manipulation instructions (RISC-V Bit-Manipulation ISA-extensions, RV32
  // instruction formats): funct7 (OP) or imm[11:5] (OP-IMM), used by the decoder and the
  // predecode.
  localparam logic [6:0] F7ZbShiftAdd = 7'b0010000;  // sh1add, sh2add, sh3add
  localparam logic [6:0] F7ZbLogicNot = 7'b0100000;  // andn, orn, xnor (the SUB/SRA funct7)
  localparam logic [6:0] F7ZbMinMaxClmul = 7'b0000101;  // min, minu, max, maxu, clmul*
  localparam logic [6:0] F7ZbRotateCount = 7'b0110000;  // rol, ror, rori, clz, ctz, cpop, sext
  localparam logic [6:0] F7ZbZextH = 7'b0000100;  // zext.h (rs2 = 0)
  localparam logic [6:0] F7ZbBclrBext = 7'b0100100;  // bclr, bext and immediate forms
  localparam logic [6:0] F7ZbBinvRev8 = 7'b0110100;  // binv, binvi, rev8
  localparam logic [6:0] F7ZbBsetOrcB = 7'b0010100;  // bset, bseti, orc.b
  // funct3 of the bit-manipulation encodings. The shift amount of a shift-add is funct3[2:1].
  localparam logic [2:0] F3ZbSh1Add = 3'b010;
  localparam logic [2:0] F3ZbSh2Add = 3'b100;
  localparam logic [2:0] F3ZbSh3Add = 3'b110;
  localparam int unsigned F3ZbShAddLsb = 1;
  localparam logic [2:0] F3ZbAndn = 3'b111;
  localparam logic [2:0] F3ZbOrn = 3'b110;
  localparam logic [2:0] F3ZbXnor = 3'b100;
  localparam logic [2:0] F3ZbMin = 3'b100;
  localparam logic [2:0] F3ZbMinu = 3'b101;
  localparam logic [2:0] F3ZbMax = 3'b110;
  localparam logic [2:0] F3ZbMaxu = 3'b111;
  localparam logic [2:0] F3ZbClmul = 3'b001;
  localparam logic [2:0] F3ZbClmulr = 3'b010;
  localparam logic [2:0] F3ZbClmulh = 3'b011;
  localparam logic [2:0] F3ZbZextH = 3'b100;
  // The shift-left and shift-right funct3 slots: rol, bclr, binv, bset, the unary counts and
  // sign extensions (001); ror, rori, bext, rev8, orc.b (101).
  localparam logic [2:0] F3ZbLeft = 3'b001;
  localparam logic [2:0] F3ZbRight = 3'b101;
  // rs2 field (imm[4:0]) of the unary instructions.
  localparam logic [4:0] Rs2ZbClz = 5'd0;
  localparam logic [4:0] Rs2ZbCtz = 5'd1;
  localparam logic [4:0] Rs2ZbCpop = 5'd2;
  localparam logic [4:0] Rs2ZbSextB = 5'd4;
  localparam logic [4:0] Rs2ZbSextH = 5'd5;
  localparam logic [4:0] Rs2ZbOrcB = 5'd7;
  localparam logic [4:0] Rs2ZbRev8 = 5'd24;

  // Role 1, the halfword is a compressed instruction: its final fields (no compressed
  // instruction accesses a CSR or divides).
  typedef struct packed {
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic       rs1_en;
    logic       rs2_en;
    logic       is_mem;
  } cmp_pd_c_t;

  // Role 2, the halfword is the first half of a 32-bit instruction (opcode, rd, funct3 and
  // rs1[0]): the classes that it decides alone and those that the second half completes.
  typedef struct packed {
    logic rs1;  // reads rs1 and is legal: JALR, branch, load, store, OP-IMM but the shifts
    logic rs2;  // reads rs2 and is legal: branch, store
    logic mem;  // memory instruction and legal: load, store, FENCE, FENCE.I
    logic sl;   // OP-IMM with funct3 001 (reads rs1 when hi.sl_ok)
    logic sr;   // OP-IMM with funct3 101 (reads rs1 when hi.sr_ok)
    logic op;   // OP (reads rs1 and rs2 when hi.op_ok[funct3])
    logic amo;  // AMO with funct3 010 (memory instruction when hi.amo_ok)
    logic cbo;  // MISC-MEM with funct3 010 and rd x0, cache-block operations enabled
    logic csr;  // SYSTEM with funct3[1:0] != 0 (CSR access when the CSR allows it)
  } cmp_pd_lo_t;

  // Role 3, the halfword is the second half of a 32-bit instruction (bits [31:16]: funct7, rs2,
  // rs1[4:1]; a CSR address; imm[11:0]).
  typedef struct packed {
    logic [7:0] op_ok;      // OP with funct3 = the bit index is legal (base, M, Zba/Zbb/Zbc/Zbs)
    logic       sl_ok;      // OP-IMM with funct3 001 is legal
    logic       sr_ok;      // OP-IMM with funct3 101 is legal
    logic       muldiv;     // funct7 of the M extension
    logic       amo_ok;     // funct5 of an AMO or SC, or of an LR with rs2 x0
    logic       cbo_ok;     // imm[11:0] of cbo.inval, cbo.clean or cbo.flush
    logic       csr_known;  // bits [31:20] name a CSR that instructions can access
  } cmp_pd_hi_t;

  // Predecode of one halfword of a fetch block, stored with it in the fetch buffer.
  typedef struct packed {
    cmp_pd_c_t  c;
    cmp_pd_lo_t lo;
    cmp_pd_hi_t hi;
  } cmp_pd_hw_t;

  // CSRs that instructions can access (dcsr and dpc only in debug mode, through the debug
  // access port); with hpm_en the performance-monitor CSRs too.
  function automatic logic cmp_csr_known(logic [11:0] addr, logic hpm_en);
    logic known;
    unique case (addr)
      CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MSTATUSH, CSR_MSCRATCH, CSR_MEPC,
      CSR_MCAUSE, CSR_MTVAL, CSR_MIP, CSR_MCYCLE, CSR_MINSTRET, CSR_MCYCLEH, CSR_MINSTRETH,
      CSR_CYCLE, CSR_TIME, CSR_INSTRET, CSR_CYCLEH, CSR_TIMEH, CSR_INSTRETH, CSR_MVENDORID,
      CSR_MARCHID, CSR_MIMPID, CSR_MHARTID:
      known = 1'b1;
      default: known = hpm_en && hpm_csr_decode(addr).known;
    endcase
    return known;
  endfunction

  // Role 1: the register fields of the expansion (RV32C chapter of the RISC-V specification)
  // where the expanded instruction reads them, and the legality of the expansion.
  function automatic cmp_pd_c_t cmp_pd_c(logic [15:0] c);
    cmp_pd_c_t pd;
    logic [4:0] rd_full;
    logic [4:0] rs2_full;
    logic [4:0] rs1_prime;
    logic [4:0] rs2_prime;
    logic [4:0] sp;
    rd_full   = c[11:7];
    rs2_full  = c[6:2];
    rs1_prime = {2'b01, c[9:7]};
    rs2_prime = {2'b01, c[4:2]};
    sp        = 5'd2;
    pd        = '0;
    unique case (c[1:0])
      2'b00: begin
        unique case (c[15:13])
          3'b000: begin  // C.ADDI4SPN, illegal with a zero immediate
            pd.rs1    = sp;
            pd.rs1_en = (c[12:5] != '0);
          end
          3'b010: begin  // C.LW
            pd.rs1    = rs1_prime;
            pd.rs1_en = 1'b1;
            pd.is_mem = 1'b1;
          end
          3'b110: begin  // C.SW
            pd.rs1    = rs1_prime;
            pd.rs2    = rs2_prime;
            pd.rs1_en = 1'b1;
            pd.rs2_en = 1'b1;
            pd.is_mem = 1'b1;
          end
          default: pd = '0;
        endcase
      end
      2'b01: begin
        unique case (c[15:13])
          3'b000: begin  // C.ADDI
            pd.rs1    = rd_full;
            pd.rs1_en = (rd_full != '0);
          end
          3'b011: begin  // C.ADDI16SP (rd x2) or C.LUI, illegal with a zero immediate
            pd.rs1    = sp;
            pd.rs1_en = (rd_full == sp) && ({c[12], c[6:2]} != '0);
          end
          3'b100: begin
            pd.rs1 = rs1_prime;
            pd.rs2 = rs2_prime;
            unique case (c[11:10])
              2'b10:   pd.rs1_en = 1'b1;  // C.ANDI
              2'b11: begin  // C.SUB, C.XOR, C.OR, C.AND; bit 12 set is reserved
                pd.rs1_en = !c[12];
                pd.rs2_en = !c[12];
              end
              default: pd.rs1_en = !c[12];  // C.SRLI, C.SRAI; shift amount bit 5 is reserved
            endcase
          end
          3'b110, 3'b111: begin  // C.BEQZ, C.BNEZ (rs2 x0)
            pd.rs1    = rs1_prime;
            pd.rs1_en = 1'b1;
          end
          default: pd = '0;  // C.JAL, C.J, C.LI: no source register
        endcase
      end
      2'b10: begin
        unique case (c[15:13])
          3'b000: begin  // C.SLLI; shift amount bit 5 is reserved
            pd.rs1    = rd_full;
            pd.rs1_en = !c[12] && (rd_full != '0);
          end
          3'b010: begin  // C.LWSP, illegal with rd x0
            pd.rs1    = sp;
            pd.rs1_en = (rd_full != '0);
            pd.is_mem = (rd_full != '0);
          end
          3'b100: begin
            pd.rs1 = rd_full;
            pd.rs2 = rs2_full;
            if (rs2_full == '0) begin
              // C.JR (illegal with rd x0), C.JALR; C.EBREAK (rd x0) reads nothing
              pd.rs1_en = (rd_full != '0);
            end else begin
              // C.MV reads rs2 only (rs1 x0); C.ADD reads both
              pd.rs1_en = c[12] && (rd_full != '0);
              pd.rs2_en = 1'b1;
            end
          end
          3'b110: begin  // C.SWSP
            pd.rs1    = sp;
            pd.rs2    = rs2_full;
            pd.rs1_en = 1'b1;
            pd.rs2_en = (rs2_full != '0);
            pd.is_mem = 1'b1;
          end
          default: pd = '0;
        endcase
      end
      default: pd = '0;  // a 32-bit instruction
    endcase
    return pd;
  endfunction

  // Role 2.
  function automatic cmp_pd_lo_t cmp_pd_lo(logic [15:0] hw, logic cbo_en);
    cmp_pd_lo_t pd;
    logic [2:0] funct3;
    funct3 = hw[14:12];
    pd     = '0;
    unique case (hw[6:0])
      OPC_JALR: pd.rs1 = (funct3 == 3'b000);
      OPC_BRANCH: begin
        pd.rs1 = (funct3 != 3'b010) && (funct3 != 3'b011);
        pd.rs2 = pd.rs1;
      end
      OPC_LOAD: begin
        pd.rs1 = (funct3 != 3'b011) && (funct3 != 3'b110) && (funct3 != 3'b111);
        pd.mem = pd.rs1;
      end
      OPC_STORE: begin
        pd.rs1 = !funct3[2] && (funct3[1:0] != 2'b11);
        pd.rs2 = pd.rs1;
        pd.mem = pd.rs1;
      end
      OPC_OP_IMM: begin
        pd.rs1 = (funct3 != F3_SLL) && (funct3 != F3_SRL_SRA);
        pd.sl  = (funct3 == F3_SLL);
        pd.sr  = (funct3 == F3_SRL_SRA);
      end
      OPC_OP: pd.op = 1'b1;
      OPC_AMO: pd.amo = (funct3 == F3_LW);
      OPC_MISC_MEM: begin
        pd.mem = (funct3 == F3_FENCE) || (funct3 == F3_FENCE_I);
        pd.cbo = cbo_en && (funct3 == 3'b010) && (hw[11:7] == '0);
      end
      OPC_SYSTEM: pd.csr = (funct3[1:0] != 2'b00);
      default: pd = '0;
    endcase
    return pd;
  endfunction

  // Role 3.
  function automatic cmp_pd_hi_t cmp_pd_hi(logic [15:0] hw, logic zb_en, logic hpm_en);
    cmp_pd_hi_t       pd;
    logic       [6:0] funct7;
    logic       [4:0] funct5;
    logic       [4:0] rs2;
    logic             base;
    funct7 = hw[15:9];
    funct5 = hw[15:11];
    rs2    = hw[8:4];
    base   = (funct7 == 7'b0000000);
    pd     = '0;
    // OP: the base and M encodings, then those of Zba, Zbb, Zbc and Zbs.
    for (int unsigned f = 0; f < 8; f++) begin
      logic [2:0] funct3;
      funct3 = 3'(f);
      pd.op_ok[f] = base || (funct7 == F7_MULDIV) ||
                    ((funct7 == F7_ALT) && ((funct3 == F3_ADD_SUB) || (funct3 == F3_SRL_SRA)));
      if (zb_en) begin
        unique case (funct7)
          F7ZbShiftAdd: begin
            pd.op_ok[f] = (funct3 == F3ZbSh1Add) || (funct3 == F3ZbSh2Add) ||
                          (funct3 == F3ZbSh3Add);
          end
          F7ZbLogicNot: begin
            pd.op_ok[f] = pd.op_ok[f] || (funct3 == F3ZbAndn) || (funct3 == F3ZbOrn) ||
                          (funct3 == F3ZbXnor);
          end
          F7ZbMinMaxClmul: begin
            pd.op_ok[f] = (funct3 == F3ZbClmul) || (funct3 == F3ZbClmulr) ||
                          (funct3 == F3ZbClmulh) || (funct3 == F3ZbMin) ||
                          (funct3 == F3ZbMinu) || (funct3 == F3ZbMax) || (funct3 == F3ZbMaxu);
          end
          F7ZbRotateCount, F7ZbBclrBext: begin
            pd.op_ok[f] = (funct3 == F3ZbLeft) || (funct3 == F3ZbRight);
          end
          F7ZbZextH: begin
            pd.op_ok[f] = (funct3 == F3ZbZextH) && (rs2 == '0);
          end
          F7ZbBinvRev8, F7ZbBsetOrcB: begin
            pd.op_ok[f] = (funct3 == F3ZbLeft);
          end
          default: begin
            pd.op_ok[f] = pd.op_ok[f];
          end
        endcase
      end
    end
    // OP-IMM shifts: SLLI, SRLI, SRAI, then the immediate and unary forms of Zbb and Zbs.
    pd.sl_ok = base;
    pd.sr_ok = base || (funct7 == F7_ALT);
    if (zb_en) begin
      unique case (funct7)
        F7ZbRotateCount: begin
          pd.sl_ok = (rs2 == Rs2ZbClz) || (rs2 == Rs2ZbCtz) || (rs2 == Rs2ZbCpop) ||
              (rs2 == Rs2ZbSextB) || (rs2 == Rs2ZbSextH);
          pd.sr_ok = 1'b1;
        end
        F7ZbBclrBext: begin
          pd.sl_ok = 1'b1;
          pd.sr_ok = 1'b1;
        end
        F7ZbBinvRev8: begin
          pd.sl_ok = 1'b1;
          pd.sr_ok = (rs2 == Rs2ZbRev8);
        end
        F7ZbBsetOrcB: begin
          pd.sl_ok = 1'b1;
          pd.sr_ok = (rs2 == Rs2ZbOrcB);
        end
        default: ;
      endcase
    end
    pd.muldiv = (funct7 == F7_MULDIV);
    // AMO: funct5 (aq and rl are free); LR has no rs2.
    unique case (funct5)
      F5_LR: pd.amo_ok = (rs2 == '0);
      F5_SC, F5_AMOSWAP, F5_AMOADD,
      F5_AMOXOR, F5_AMOAND, F5_AMOOR,
      F5_AMOMIN, F5_AMOMAX, F5_AMOMINU,
      F5_AMOMAXU:
      pd.amo_ok = 1'b1;
      default: pd.amo_ok = 1'b0;
    endcase
    // Zicbom: imm[11:0] 0, 1 and 2 (cbo.inval, cbo.clean, cbo.flush).
    pd.cbo_ok    = (hw[15:4] == 12'h000) || (hw[15:4] == 12'h001) || (hw[15:4] == 12'h002);
    pd.csr_known = cmp_csr_known(hw[15:4], hpm_en);
    return pd;
  endfunction

  // All three roles of one halfword.
  function automatic cmp_pd_hw_t cmp_predecode_hw(logic [15:0] hw, logic zb_en, logic hpm_en,
                                                  logic cbo_en);
    cmp_pd_hw_t pd;
    pd.c  = cmp_pd_c(hw);
    pd.lo = cmp_pd_lo(hw, cbo_en);
    pd.hi = cmp_pd_hi(hw, zb_en, hpm_en);
    return pd;
  endfunction

  // The fields of a compressed instruction.
  function automatic cmp_pd_t cmp_pd_of_c(cmp_pd_c_t c);
    cmp_pd_t pd;
    pd        = '0;
    pd.rs1    = c.rs1;
    pd.rs2    = c.rs2;
    pd.rs1_en = c.rs1_en;
    pd.rs2_en = c.rs2_en;
    pd.is_mem = c.is_mem;
    return pd;
  endfunction

  // The fields of a 32-bit instruction from the roles 2 and 3 of its halves and the halves'
  // bits (funct3, the register numbers, the read-only bits of a CSR address): a few gates after
  // the head multiplexer.
  function automatic cmp_pd_t cmp_pd_join(cmp_pd_lo_t lo, cmp_pd_hi_t hi, logic [15:0] lo_hw,
                                          logic [15:0] hi_hw);
    cmp_pd_t       pd;
    logic    [2:0] funct3;
    logic          rs1_nz;
    logic          rs2_nz;
    logic          op_ok;
    logic          amo_ok;
    logic          cbo_ok;
    logic          csr_ro;
    logic          csr_ok;
    funct3 = lo_hw[14:12];
    pd = '0;
    pd.rs1 = {hi_hw[3:0], lo_hw[15]};
    pd.rs2 = hi_hw[8:4];
    rs1_nz = (pd.rs1 != '0);
    rs2_nz = (pd.rs2 != '0);
    op_ok = lo.op && hi.op_ok[funct3];
    amo_ok = lo.amo && hi.amo_ok;
    cbo_ok = lo.cbo && hi.cbo_ok;
    // CSR address bits [11:10] = 11: read-only; CSRRW(I) always writes, the set and clear forms
    // write only with a non-zero rs1 field.
    csr_ro = (hi_hw[15:14] == 2'b11);
    csr_ok = lo.csr && hi.csr_known && !(csr_ro && ((funct3[1:0] == 2'b01) || rs1_nz));
    pd.rs1_en = rs1_nz && (lo.rs1 || (lo.sl && hi.sl_ok) || (lo.sr && hi.sr_ok) || op_ok ||
                           amo_ok || cbo_ok || (csr_ok && !funct3[2]));
    // An LR is legal only with rs2 x0.
    pd.rs2_en = rs2_nz && (lo.rs2 || op_ok || amo_ok);
    pd.is_mem = lo.mem || amo_ok || cbo_ok;
    pd.is_csr = csr_ok;
    pd.is_div = lo.op && hi.muldiv && funct3[2];
    return pd;
  endfunction

  // The predecoded fields of a whole instruction as the fetch buffer presents it (a compressed
  // one in bits [15:0]): the reference of the assertions on the stored predecode.
  function automatic cmp_pd_t cmp_predecode(word_t insn, logic compressed, logic zb_en,
                                            logic hpm_en, logic cbo_en);
    cmp_pd_t    pd;
    cmp_pd_lo_t lo;
    cmp_pd_hi_t hi;
    if (compressed) begin
      pd = cmp_pd_of_c(cmp_pd_c(insn[15:0]));
    end else begin
      lo = cmp_pd_lo(insn[15:0], cbo_en);
      hi = cmp_pd_hi(insn[31:16], zb_en, hpm_en);
      pd = cmp_pd_join(lo, hi, insn[15:0], insn[31:16]);
    end
    return pd;
  endfunction

endpackage
