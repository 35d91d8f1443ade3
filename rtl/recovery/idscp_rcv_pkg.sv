// idscp_rcv_pkg: types and constants of the recovery unit (checkpoint and rollback of the
// compute harts, Cfg.recovery). Trigger codes, event kinds, unit states, the recovery window's
// register offsets and the per-hart status reported to it.
package idscp_rcv_pkg;

  import idscp_pkg::*;

  // Rollback trigger codes (rollback record cause, EMU syndrome[2:0]).
  typedef enum logic [2:0] {
    TRIG_NONE     = 3'd0,  // escalation by a double-bit error of the log or checkpoint file
    TRIG_PARITY   = 3'd1,  // register-file parity error on a source operand in W
    TRIG_MISMATCH = 3'd2,  // redundant-thread mismatch
    TRIG_WDT      = 3'd3,  // watchdog stage-1 time-out of the hart
    TRIG_CMD      = 3'd4,  // ROLLBACK command of the run controller
    TRIG_LOG_CE   = 3'd5,  // corrected single-bit error of a log entry (event only)
    TRIG_CKPT_CE  = 3'd6,  // corrected single-bit error of a checkpoint word (event only)
    TRIG_CSR_CE   = 3'd7   // corrected single-bit error of a checkpoint CSR word (event only)
  } rcv_trig_e;

  // Unit state of one hart (RCV_STATUS[1:0] reads run or commit for RCV_RUN).
  typedef enum logic [1:0] {
    RCV_RUN     = 2'd0,  // running; commits in the background
    RCV_WAIT    = 2'd1,  // killed: waiting for the declared commits to end
    RCV_RESTORE = 2'd2,  // reading the checkpoint file into the register file, then redirect
    RCV_STOP    = 2'd3   // stopped by an escalation until a restart
  } rcv_state_e;

  // RCV_STATUS[1:0] encodings.
  localparam logic [1:0] StatusRun = 2'd0;
  localparam logic [1:0] StatusCommit = 2'd1;
  localparam logic [1:0] StatusRollback = 2'd2;
  localparam logic [1:0] StatusStopped = 2'd3;

  // Checkpoint file rows: row 0 holds the checkpoint PC, row r (1..31) holds xr.
  localparam int unsigned CkptRows = 32;
  localparam int unsigned CkptRowW = 5;
  localparam logic [CkptRowW-1:0] CkptPcRow = 5'd0;

  // CSR part of the checkpoint: seven (39,32) SECDED words (idscp_rcv_csr_ckpt), in this
  // order; the mstatus word holds MIE and MPIE at their mstatus positions.
  localparam int unsigned CkptCsrWords = 7;
  localparam int unsigned CkptCsrMstatus = 0;
  localparam int unsigned CkptCsrMie = 1;
  localparam int unsigned CkptCsrMtvec = 2;
  localparam int unsigned CkptCsrMepc = 3;
  localparam int unsigned CkptCsrMcause = 4;
  localparam int unsigned CkptCsrMtval = 5;
  localparam int unsigned CkptCsrMscratch = 6;
  localparam int unsigned CkptMstatusMie = 3;
  localparam int unsigned CkptMstatusMpie = 7;
  // EMU syndrome bit of an escalation by a double-bit error of a checkpoint CSR word.
  localparam int unsigned CkptCsrSynBit = 9;

  // Error injection into a (39,32) codeword of the unit (log entry, checkpoint word, checkpoint
  // CSR word): bits bit_a and, with two, bit_b of an armed control; an index past the codeword
  // flips nothing. The controls come from the EMU's flops, so the masks settle long before the
  // encoder outputs that they meet in one XOR per bit.
  function automatic logic [idscp_secded_pkg::CodeWidth-1:0] rcv_inj_mask(inj_ctrl_t c);
    logic [idscp_secded_pkg::CodeWidth-1:0] m;
    for (int unsigned i = 0; i < idscp_secded_pkg::CodeWidth; i++) begin
      m[i] = c.armed && ((32'(c.bit_a) == i) || (c.two && (32'(c.bit_b) == i)));
    end
    return m;
  endfunction

  // The writable CSRs of a hart, as the compute pipeline's CSR file holds them (the layout of
  // its checkpoint type).
  typedef struct packed {
    logic  mie_bit;
    logic  mpie;
    word_t mie;
    addr_t mtvec;
    addr_t mepc;
    word_t mcause;
    word_t mtval;
    word_t mscratch;
  } rcv_csr_t;

  // Instructions of a hart that may be in flight when its issue is stopped (D, X, M, W): the
  // log and the held-store queue keep this many entries free for them.
  localparam int unsigned RcvReserve = 4;

  // Held-store entries per hart: half the log entries.
  function automatic int unsigned rcv_store_entries(int unsigned log_entries);
    return log_entries / 2;
  endfunction

  // Recovery window offsets (inside CMPREG_RCV).
  localparam logic [10:0] RCV_ENABLE = 11'h000;
  localparam logic [10:0] RCV_INTERVAL = 11'h004;
  localparam logic [10:0] RCV_WDT_ENABLE = 11'h008;
  localparam logic [10:0] RCV_HART_BASE = 11'h100;  // + 0x10 * (h - 1)
  localparam int unsigned RcvHartSlotBits = 4;  // a hart's slot is 0x10 bytes
  localparam logic [3:0] RCV_CKPT_PC = 4'h0;  // offset inside a hart's slot
  localparam logic [3:0] RCV_STATUS = 4'h4;
  localparam int unsigned RcvIntervalW = 7;

  // Status of one hart for the recovery window.
  typedef struct packed {
    addr_t      ckpt_pc;
    logic [1:0] state;
    logic       active;
    logic       trig;
    logic [7:0] rollbacks;
    logic [7:0] log_used;
    logic [4:0] st_used;
  } rcv_status_t;

  // Event of one hart's unit before the merge into the pipeline's error port.
  typedef struct packed {
    err_sev_e    sev;
    addr_t       addr;
    logic [15:0] syndrome;
  } rcv_event_t;

  // ---------------------------------------------------------------------------------------------
  // Redundant-thread mode (Cfg.rtm): pairs of harts (2p + 1 leading, 2p + 2 trailing).
  // ---------------------------------------------------------------------------------------------

  // Recovery window offsets of the mode.
  localparam logic [10:0] RTM_CTRL = 11'h00C;
  localparam logic [10:0] RTM_STATUS_BASE = 11'h010;  // + 4 * p
  localparam logic [10:0] RTM_LAST = 11'h01F;  // last offset of the mode's registers

  // Record numbers of a pair, modulo 256; the lag never exceeds RtmLagMax, so that an entry's
  // number is unambiguous within the records in flight between the harts.
  localparam int unsigned RtmCntW = 8;
  typedef logic [RtmCntW-1:0] rtm_cnt_t;
  localparam int unsigned RtmLagMax = 128;
  // Instructions of the leading hart that a queue or the lag does not count yet when it is issued:
  // the ones in X, M and W, and the one issued in this cycle (the push register counts as used).
  localparam int unsigned RtmReserve = 4;

  // Kinds of a load value queue entry.
  typedef enum logic [2:0] {
    LVQ_ACCESS = 3'd0,  // load, LR, SC, AMO, or a store performed after commit
    LVQ_FAULT  = 3'd1,  // trap whose cause comes from the load-store unit
    LVQ_IRQ    = 3'd2,  // interrupt trap
    LVQ_CSR    = 3'd3,  // read of a non-deterministic CSR
    LVQ_MARK   = 3'd4   // a commit point of the pair: a record with a CSR effect, or an interval
  } lvq_kind_e;

  // Class of a MARK entry: an interval mark (its commit point lies before the record, its
  // signature is the one before the record) or a record with a CSR effect (after the record).
  typedef enum logic [1:0] {
    MARK_POINT = 2'd0,  // interval mark
    MARK_TRAP  = 2'd1,  // trap by the instruction's own exception
    MARK_MRET  = 2'd2,  // MRET
    MARK_CSR   = 2'd3   // CSR write (of a CSR that is not read from the queue)
  } rtm_mark_e;

  // Register-write signature of a hart of a pair: a 32-bit multiple-input signature register
  // with the primitive polynomial x^32 + x^22 + x^2 + x + 1 (the bits below x^32); a write of
  // value v to register r steps it as S' = x * S + (v ^ (r << 27)) mod P.
  localparam logic [31:0] RtmSigPoly = 32'h0040_0007;
  localparam int unsigned RtmSigRdLsb = 27;

  function automatic logic [31:0] rtm_sig_step(logic [31:0] s, logic [4:0] rd, logic [31:0] v);
    logic [31:0] d;
    d = v ^ {rd, RtmSigRdLsb'(0)};
    return {s[30:0], 1'b0} ^ (s[31] ? RtmSigPoly : 32'h0) ^ d;
  endfunction

  // Mismatch kinds (RTM_STATUS[10:8], EMU syndrome[2:0]).
  typedef enum logic [2:0] {
    MIS_NONE  = 3'd0,
    MIS_STORE = 3'd1,  // held store: address, size or data
    MIS_LOAD  = 3'd2,  // an access of the load value queue, or a fault's address
    MIS_IRQ   = 3'd3,  // interrupt point at a completion of the trailing hart
    MIS_ORDER = 3'd4,  // the sequence of accesses, faults, interrupts, CSR reads and marks
    MIS_CSR   = 3'd5,  // CSR address of a CSR read, address or data of a CSR write
    MIS_SIG   = 3'd6   // register-write signatures at a commit point of the pair
  } rtm_mis_e;

  // Load value queue entry. addr: the access address, or the CSR address; wdata: the store data,
  // or the CSR write data; value: the rd value (load data, AMO old word, SC result, CSR value),
  // the trap cause, or the PC of a MARK record; sig: the leading hart's register-write signature
  // after the record (before it for an interval mark).
  typedef struct packed {
    rtm_cnt_t               cnt;
    lvq_kind_e              kind;
    rtm_mark_e              mark;
    logic                   cpl;     // a completion (performed after the park)
    logic                   csr_we;  // a CSR instruction that writes its CSR
    idscp_cmp_pkg::lsu_op_e op;
    amo_op_e                amo;
    logic [3:0]             be;
    addr_t                  addr;
    word_t                  wdata;
    word_t                  value;
    word_t                  sig;
  } lvq_ent_t;

  // Store compare queue entry: a held store of the leading hart.
  typedef struct packed {
    rtm_cnt_t   cnt;
    logic [3:0] be;
    addr_t      addr;
    word_t      wdata;
  } scq_ent_t;

  // The W-stage record of one cycle, as the pair sees it (from the pipeline's W stage).
  typedef struct packed {
    logic                   rec;        // a record (retire or trap) of the W hart
    logic [2:0]             hidx;       // W hart index (hart id - 1)
    addr_t                  pc;
    logic                   trap;
    logic                   trap_irq;
    logic [4:0]             cause;
    logic                   cpl;
    logic                   exc;        // an exception of the instruction itself (or its fault)
    logic                   is_mem;     // load, store, LR, SC, AMO (not FENCE, FENCE.I)
    idscp_cmp_pkg::lsu_op_e op;
    amo_op_e                amo;
    logic [3:0]             be;
    addr_t                  addr;
    word_t                  wdata;
    logic                   is_csr;
    logic [11:0]            csr_addr;
    logic                   csr_we;     // the record writes its CSR
    word_t                  csr_wdata;
    logic                   mret;       // the record is an MRET
    logic                   rf_we;      // the record writes rd (the register-file write)
    logic [4:0]             rd;
    word_t                  rd_value;   // the value written to rd
    // The W instruction's own fields (the trailing hart's write as its W flops give it)
    logic                   ins_rd_we;
    logic                   is_load;
    word_t                  result;
  } rtm_w_t;

  // The M-stage instruction of one cycle, for the checks of a trailing hart.
  typedef struct packed {
    logic                   valid;
    logic [2:0]             hidx;
    logic                   cpl;
    logic                   exc;
    logic                   is_mem;
    idscp_cmp_pkg::lsu_op_e op;
    amo_op_e                amo;
    logic [3:0]             be;
    addr_t                  addr;
    word_t                  wdata;
    logic                   is_csr;
    logic [11:0]            csr_addr;
    logic                   csr_we;
    word_t                  csr_wdata;
    addr_t                  pc;
    logic                   is_div;
    logic                   is_mret;
    logic                   rd_we;
    logic [4:0]             rd;
    word_t                  result;
  } rtm_m_t;

  // Flags for the trailing hart's instruction in W (registered from its check in M).
  typedef struct packed {
    logic       irq;      // take an interrupt trap with cause
    logic       mis;      // mismatch: the instruction does not execute
    rtm_mis_e   kind;
    logic       fault;    // take the access fault with cause
    logic [4:0] cause;
    logic       sub;      // rd takes value (an access or a CSR read)
    logic       csr;      // the value replaces a CSR read
    word_t      value;
    logic       pop_lvq;  // the record consumes the oldest LVQ entry
    logic       pop_scq;  // the record consumes the oldest SCQ entry
    logic       perf;     // the consumed LVQ entry is a completion
    logic       bnd;      // a commit point of the pair after the record
    logic       pre;      // a commit point of the pair before the record (interval mark)
  } rtm_wflag_t;

  // Status of one pair for the recovery window.
  typedef struct packed {
    logic [7:0] mismatches;
    logic [2:0] last_kind;
    logic       on;
    logic [6:0] lvq_used;
    logic [4:0] scq_used;
    logic [7:0] lag;
  } rtm_status_t;

  // A CSR of the trailing hart that is read from the load value queue: mhartid, mip and the
  // counters (machine counters 0xB00..0xB1F, 0xB80..0xB9F; user views 0xC00..0xC1F,
  // 0xC80..0xC9F).
  function automatic logic rtm_csr_nondet(logic [11:0] addr);
    logic counter;
    counter = ((addr[11:8] == 4'hB) || (addr[11:8] == 4'hC)) && (addr[6:5] == 2'b00);
    return counter || (addr == 12'hF14) || (addr == 12'h344);
  endfunction

  // Pair state that the trailing hart's unit reports to its pair.
  typedef struct packed {
    logic       can_take;   // a trigger would be taken now
    logic       trig;       // a trigger is pending
    logic       bnd;        // a commit point is declared in this cycle
    logic       discard;    // the open interval is discarded in this cycle (rollback, escalation)
    logic       rb_start;   // the rollback record is formed in this cycle (not an escalation)
    logic       started;    // the hart has started since its last restart
    logic       start;      // the start redirect of the hart in this cycle
    logic       open;       // the open interval holds records
    logic [7:0] open_rec;   // records of the open interval
    rcv_trig_e  trig_code;
    addr_t      cur_pc;     // the PC after the hart's last record
  } rcv_pair_info_t;

endpackage
