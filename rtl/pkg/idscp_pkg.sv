// idscp_pkg: shared types of the Idaho-SCP complex.
// Hart and master identifiers, the address map, and every internal interface as packed structs:
// TCM port, memory port into the AXI manager, register bus, error event, retire interface, debug
// access port, run-control signals and interrupt lines. Each request interface is a valid/ready
// pair around the request struct; responses are valid-only (a requester never back-pressures a
// response). Sizes come from the upper bounds in idscp_cfg_pkg so that the structs do not depend on
// the configuration.
package idscp_pkg;

  import idscp_cfg_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Widths and identifiers
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XLen = 32;
  localparam int unsigned AddrW = 32;
  localparam int unsigned HartIdW = 3;  // hart 0: control core, 1..7: compute harts
  localparam int unsigned EpochW = 2;  // per-hart restart epoch
  localparam int unsigned MemTagW = 2;  // per-source tag on the memory port
  localparam int unsigned TcmTagW = 4;  // requester tag echoed by the TCM port

  typedef logic [XLen-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [63:0] dword_t;
  typedef logic [HartIdW-1:0] hart_id_t;
  typedef logic [EpochW-1:0] epoch_t;

  localparam hart_id_t CtrlHartId = '0;

  // ---------------------------------------------------------------------------------------------
  // Address map (identical for both cores). TCM windows are 1 MB; a configuration's TCM is
  // mirrored nowhere: an access past its size inside the window is an access fault.
  // ---------------------------------------------------------------------------------------------
  localparam addr_t ItcmBase = 32'h0000_0000;
  localparam addr_t DtcmBase = 32'h0010_0000;
  localparam int unsigned TcmWindowBits = 20;
  localparam addr_t SharedRegBase = 32'h0020_0000;  // shared register segment, 64 KB
  localparam addr_t PrivRegBase = 32'h0021_0000;  // control-core private segment, 64 KB
  localparam addr_t AxisRegBase = 32'h0022_0000;  // AXI subordinate's own registers, 4 KB
  localparam int unsigned RegSegmentBits = 16;
  localparam int unsigned RegBlockBits = 12;  // each register block is 4 KB
  localparam addr_t FastPageBase = 32'hFFFF_F800;  // hart fast page, top 2 KB
  localparam int unsigned FastPageBits = 11;
  localparam int unsigned SegmentBits = 28;  // external segments of 256 MB
  localparam int unsigned NumSegments = 16;

  typedef enum logic [2:0] {
    REGION_ITCM      = 3'd0,
    REGION_DTCM      = 3'd1,
    REGION_SHARED    = 3'd2,
    REGION_PRIVATE   = 3'd3,
    REGION_AXIS      = 3'd4,
    REGION_FAST_PAGE = 3'd5,
    REGION_EXTERNAL  = 3'd6,
    REGION_HOLE      = 3'd7
  } region_e;

  // Region decode of a 32-bit address. The first 4 MB of segment 0 are internal; an address there
  // that no block claims is a hole (access fault). Everything outside is external memory, mapped
  // through the segment table, except the hart fast page at the top of segment 15.
  function automatic region_e decode_region(addr_t addr);
    region_e region;
    if (addr[AddrW-1:TcmWindowBits] == ItcmBase[AddrW-1:TcmWindowBits]) begin
      region = REGION_ITCM;
    end else if (addr[AddrW-1:TcmWindowBits] == DtcmBase[AddrW-1:TcmWindowBits]) begin
      region = REGION_DTCM;
    end else if (addr[AddrW-1:RegSegmentBits] == SharedRegBase[AddrW-1:RegSegmentBits]) begin
      region = REGION_SHARED;
    end else if (addr[AddrW-1:RegSegmentBits] == PrivRegBase[AddrW-1:RegSegmentBits]) begin
      region = REGION_PRIVATE;
    end else if (addr[AddrW-1:RegBlockBits] == AxisRegBase[AddrW-1:RegBlockBits]) begin
      region = REGION_AXIS;
    end else if (addr[AddrW-1:FastPageBits] == FastPageBase[AddrW-1:FastPageBits]) begin
      region = REGION_FAST_PAGE;
    end else if (addr[AddrW-1:22] == '0) begin
      region = REGION_HOLE;
    end else begin
      region = REGION_EXTERNAL;
    end
    return region;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // TCM port. A 64-bit lane-aligned port: byte i of wdata, rdata and be belongs to address
  // {addr[31:3], i}. ITCM rows are 64 bits; DTCM words are 32 bits and the controller uses the half
  // selected by addr[2]. A request is granted in the cycle valid and ready are both high; its
  // response is valid exactly TcmRspLatency cycles later, driven from a flop, and is never
  // back-pressured.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TcmRspLatency = 2;

  typedef enum logic [1:0] {
    TCM_MST_CC    = 2'd0,   // control core (fetch and data): highest priority
    TCM_MST_EXT   = 2'd1,   // AXI subordinate and debug system bus
    TCM_MST_CMP   = 2'd2,   // compute core (fetch and data)
    TCM_MST_SCRUB = 2'd3    // background scrubber: lowest priority
  } tcm_master_e;

  typedef enum logic [2:0] {
    TCM_OP_READ  = 3'd0,
    TCM_OP_WRITE = 3'd1,
    TCM_OP_AMO   = 3'd2,
    TCM_OP_LR    = 3'd3,
    TCM_OP_SC    = 3'd4
  } tcm_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // Value an RV32A AMO writes: function of the old memory word and the register operand (one
  // 32-bit adder and two comparators in parallel).
  function automatic word_t amo_apply(amo_op_e op, word_t old_word, word_t operand);
    logic less_signed;
    logic less_unsigned;
    less_signed   = $signed(old_word) < $signed(operand);
    less_unsigned = old_word < operand;
    unique case (op)
      AMO_SWAP: return operand;
      AMO_ADD:  return old_word + operand;
      AMO_XOR:  return old_word ^ operand;
      AMO_AND:  return old_word & operand;
      AMO_OR:   return old_word | operand;
      AMO_MIN:  return less_signed ? old_word : operand;
      AMO_MAX:  return less_signed ? operand : old_word;
      AMO_MINU: return less_unsigned ? old_word : operand;
      AMO_MAXU: return less_unsigned ? operand : old_word;
      default:  return operand;
    endcase
  endfunction

  typedef struct packed {
    tcm_master_e        master;
    hart_id_t           hart;
    addr_t              addr;
    tcm_op_e            op;
    amo_op_e            amo;     // AMO function, with op == TCM_OP_AMO (32-bit only)
    logic [7:0]         be;      // byte enables, lane-aligned; reads may use all ones
    dword_t             wdata;   // lane-aligned write data
    logic [TcmTagW-1:0] tag;     // echoed in the response
  } tcm_req_t;

  typedef struct packed {
    dword_t             rdata;    // lane-aligned, corrected; AMO and LR return the old word
    logic               poison;   // uncorrectable data (double-bit error)
    logic               error;    // access denied (firewall), out of range, or AMO misuse
    logic               sc_fail;  // SC did not write (reservation lost)
    logic [TcmTagW-1:0] tag;
  } tcm_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Memory port into the AXI manager. Reads are single beats or 4-beat wrapping line refills
  // (critical doubleword first); writes are single beats carrying their data and strobes, or (the
  // D-cache's write-backs, write and burst set) four beats of a line in consecutive requests. The
  // AXI ID is {src, hart, epoch, tag}. Responses are routed back by src to the requester's port.
  // An exclusive access (excl, AxLOCK) is a single-beat word of the compute uncached port; its
  // response reports EXOKAY in exokay.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MEM_SRC_CC_I = 3'd0,  // control-core instruction fetch (uncached)
    MEM_SRC_CC_D = 3'd1,  // control-core data (uncached)
    MEM_SRC_IC = 3'd2,  // I-cache refill
    MEM_SRC_DC = 3'd3,  // D-cache fill and prefetch
    MEM_SRC_SB = 3'd4,  // compute store buffer
    MEM_SRC_UNC = 3'd5,  // compute uncached (device) load
    MEM_SRC_DBG = 3'd6,  // debug system bus
    MEM_SRC_TRACE = 3'd7  // instruction trace, system-memory sink (Cfg.trace)
  } mem_src_e;

  localparam int unsigned NumMemSrcs = 8;
  localparam int unsigned AxiIdW = 3 + HartIdW + EpochW + MemTagW;

  typedef struct packed {
    mem_src_e           src;
    hart_id_t           hart;
    epoch_t             epoch;
    logic [MemTagW-1:0] tag;         // requester's own index (D-cache fill tag, fetch slot)
    addr_t              addr;        // 32-bit internal address; the segment table maps bits [31:28]
    logic               write;
    logic               burst;       // 1: 4-beat wrapping line refill, 0: single beat
    logic [1:0]         size;        // log2 of bytes of a single beat: 0..3
    logic               privileged;  // machine mode (AxPROT[0])
    logic               instr;       // instruction access (AxPROT[2])
    dword_t             wdata;       // lane-aligned by addr[2:0]
    logic [7:0]         wstrb;
    logic               excl;        // exclusive access (AxLOCK), compute uncached port only
    logic               wuser;       // write beat poison (WUSER), D-cache write-back bursts only
  } mem_req_t;

  typedef struct packed {
    mem_src_e           src;
    hart_id_t           hart;
    epoch_t             epoch;
    logic [MemTagW-1:0] tag;
    logic               write;   // 1: write acknowledge, 0: read data beat
    dword_t             rdata;
    logic               last;    // last beat of a read, always 1 for a write acknowledge
    logic               error;   // SLVERR, DECERR, segment denied or response timeout
    logic               poison;  // RUSER poison or read error
    logic               exokay;  // RRESP or BRESP EXOKAY (read by exclusive requesters only)
  } mem_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Register bus. Requests are valid/ready; each accepted request gets exactly one response,
  // in order, one or more cycles later. Addresses are full 32-bit addresses.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RB_MST_CC  = 2'd0,  // control core data port
    RB_MST_CMP = 2'd1,  // compute core load-store unit (hart in the request)
    RB_MST_EXT = 2'd2,  // AXI subordinate
    RB_MST_DBG = 2'd3   // debug system bus
  } rb_master_e;

  typedef struct packed {
    rb_master_e master;
    hart_id_t hart;
    addr_t addr;
    logic write;
    logic [3:0] strb;
    word_t wdata;
  } rb_req_t;

  typedef struct packed {
    word_t rdata;
    logic  error;  // decode hole, denied access or read of a write-only field
  } rb_rsp_t;

  // Segment table entry (control-core programmed, private segment). Exported to the compute core
  // (cacheability, access check, exclusive accesses) and used by the AXI manager (address
  // extension, AxCACHE). excl is 0 in configurations without AXI exclusives, wb without the
  // write-back D-cache.
  typedef struct packed {
    logic [11:0] axi_base;    // AXI address bits [39:28] of the segment
    logic        cacheable;   // compute accesses go through the caches
    logic        device;      // device memory: non-speculative, in order, never merged
    logic        cmp_enable;  // compute harts may access the segment
    logic        excl;        // exclusive-capable: compute LR.W, SC.W, AMOs as AXI exclusives
    logic        wb;          // with cacheable: write-back (D-cache), else write-through
  } seg_attr_t;

  // Firewall window of the control core's private DTCM area, as byte offsets inside the DTCM.
  // Exported by the TCM subsystem so that the load-store unit can fault a store precisely.
  typedef struct packed {
    addr_t base;
    addr_t size;
  } fw_window_t;

  // ---------------------------------------------------------------------------------------------
  // Error events into the error management unit: at most one per source per cycle.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    ERR_SRC_ITCM       = 5'd0,
    ERR_SRC_DTCM       = 5'd1,
    ERR_SRC_IC         = 5'd2,
    ERR_SRC_DC         = 5'd3,
    ERR_SRC_CMP_RF     = 5'd4,
    ERR_SRC_CC_VOTER   = 5'd5,
    ERR_SRC_CTQ_VOTER  = 5'd6,
    ERR_SRC_AXI        = 5'd7,
    ERR_SRC_FIREWALL   = 5'd8,
    ERR_SRC_WDT        = 5'd9,
    ERR_SRC_QUIESCE    = 5'd10,
    ERR_SRC_AXIS       = 5'd11,
    // Voter disagreements of the triplicated supervision units (corrected errors)
    ERR_SRC_WDT_VOTER  = 5'd12,  // watchdog, both clock domains
    ERR_SRC_RC_VOTER   = 5'd13,  // run controller
    ERR_SRC_EMU_VOTER  = 5'd14,  // error management unit and injection block
    ERR_SRC_INTC_VOTER = 5'd15,  // interrupt controller and timer
    ERR_SRC_RB_VOTER   = 5'd16,  // register-bus private segment and status block
    ERR_SRC_RCV        = 5'd17,  // compute-hart recovery: rollback (corrected), escalation
    ERR_SRC_RTM        = 5'd18   // redundant-thread mismatch of a hart pair
  } err_src_e;

  localparam int unsigned NumErrSrcs = 18;

  typedef enum logic [1:0] {
    SEV_CORRECTED   = 2'd0,
    SEV_DEFERRED    = 2'd1,  // poison: data marked bad, consumer decides
    SEV_UNCORRECTED = 2'd2,  // uncorrected, contained
    SEV_FATAL       = 2'd3
  } err_sev_e;

  typedef struct packed {
    logic valid;
    err_src_e src;
    err_sev_e sev;
    hart_id_t hart;
    addr_t addr;
    logic [15:0] syndrome;
  } err_event_t;

  // Record bank of an error source: the configuration's table (idscp_cfg_pkg::cfg_t).
  function automatic logic [EmuBankIdxW-1:0] emu_bank_of(cfg_t cfg, err_src_e src);
    return cfg.emu_bank_of_src[src];
  endfunction

  // Event ports into the error management unit. Each port carries at most one event per cycle;
  // any number of ports may carry an event in the same cycle. The record bank of an event comes
  // from its src field (emu_bank_of), not from the port, so one port may carry several sources
  // (the scrubber reports ITCM and DTCM words).
  typedef enum logic [4:0] {
    ERR_PORT_ITCM       = 5'd0,   // ITCM SECDED on a read (both lanes folded into one event)
    ERR_PORT_DTCM0      = 5'd1,   // DTCM bank 0 SECDED on a read
    ERR_PORT_DTCM1      = 5'd2,   // DTCM bank 1 SECDED on a read
    ERR_PORT_SCRUB      = 5'd3,   // background scrubber (src ITCM or DTCM)
    ERR_PORT_TCM_FW     = 5'd4,   // TCM firewall (compute write to ITCM or private window)
    ERR_PORT_IC         = 5'd5,   // I-cache tag or data parity, refill bus error
    ERR_PORT_DC         = 5'd6,   // D-cache tag parity, data SECDED; exclusive access not granted
    ERR_PORT_DC_UPD     = 5'd7,   // D-cache store update merge (read of the line's old word)
    ERR_PORT_CMP_FW     = 5'd8,   // load-store unit precise firewall fault
    ERR_PORT_RF         = 5'd9,   // compute register-file parity (with the hart)
    ERR_PORT_CC_VOTER   = 5'd10,  // control-core voter disagreement (one per cycle)
    ERR_PORT_CTQ_VOTER  = 5'd11,  // context-queue voter disagreement (one per cycle)
    ERR_PORT_AXIM       = 5'd12,  // AXI manager SLVERR, DECERR, response time-out
    ERR_PORT_AXIS       = 5'd13,  // AXI subordinate denied or poisoned access
    ERR_PORT_WDT        = 5'd14,  // watchdog stage-1 or stage-2 expiry
    ERR_PORT_QUIESCE    = 5'd15,  // run-controller quiesce time-out
    ERR_PORT_WDT_VOTER  = 5'd16,  // watchdog voter disagreement (one per cycle)
    ERR_PORT_RC_VOTER   = 5'd17,  // run-controller voter disagreement (one per cycle)
    ERR_PORT_EMU_VOTER  = 5'd18,  // EMU voter disagreement, fed back into its own intake
    ERR_PORT_INTC_VOTER = 5'd19,  // interrupt-controller voter disagreement (one per cycle)
    ERR_PORT_RB_VOTER   = 5'd20   // register-bus private segment and status voter disagreement
  } err_port_e;

  localparam int unsigned NumErrPorts = 21;

  // ---------------------------------------------------------------------------------------------
  // Error injection into the protected arrays. One control per array (error injection register
  // block, private segment). While armed, the next write of the array flips codeword bit bit_a
  // (and bit_b when two is set) of the written codeword; the array pulses done in that write's
  // cycle and the register clears itself. The codeword bit numbering of each array (data bits,
  // then check or parity bits) is in its unit chapter; a bit index past the codeword width flips
  // nothing. The index reaches every bit of the widest codeword (I-cache data, 66 bits).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned InjBitW = 7;

  typedef struct packed {
    logic               armed;
    logic               two;    // flip bit_b as well (double-bit error)
    logic [InjBitW-1:0] bit_a;
    logic [InjBitW-1:0] bit_b;
  } inj_ctrl_t;

  localparam int unsigned InjItcm = 0;
  localparam int unsigned InjDtcm0 = 1;
  localparam int unsigned InjDtcm1 = 2;
  localparam int unsigned InjIcData = 3;
  localparam int unsigned InjIcTag = 4;
  localparam int unsigned InjDcData = 5;
  localparam int unsigned InjDcTag = 6;
  localparam int unsigned InjCmpRfBase = 7;  // + (hart id - 1)
  localparam int unsigned NumInjFixed = 7;

  // With the recovery unit, after the register files: the recovery log of every compute hart,
  // then its checkpoint file, then its checkpoint CSR words (+ (hart id - 1) each).
  function automatic int unsigned inj_rcv_log_base(cfg_t cfg);
    return InjCmpRfBase + cfg.num_cmp_harts;
  endfunction

  function automatic int unsigned inj_rcv_ckpt_base(cfg_t cfg);
    return InjCmpRfBase + 2 * cfg.num_cmp_harts;
  endfunction

  function automatic int unsigned inj_rcv_csr_base(cfg_t cfg);
    return InjCmpRfBase + 3 * cfg.num_cmp_harts;
  endfunction

  // Injection arrays of the recovery unit per compute hart (index i of its injection ports
  // [h][i]): the log, the checkpoint file, the checkpoint CSR words.
  localparam int unsigned InjRcvLog = 0;
  localparam int unsigned InjRcvCkpt = 1;
  localparam int unsigned InjRcvCsr = 2;
  localparam int unsigned NumInjRcv = 3;

  // Injection controls of a configuration: the fixed arrays, one register file per hart and,
  // with the recovery unit, one log, one checkpoint file and one set of checkpoint CSR words per
  // hart.
  function automatic int unsigned num_inj_arrays(cfg_t cfg);
    return NumInjFixed + (cfg.recovery ? 1 + NumInjRcv : 1) * cfg.num_cmp_harts;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Context transfer queue view of one compute hart, for the load-store unit's fast-page pop at
  // D-cache hit latency. Combinational from the queue's voted state. The load-store unit reads
  // word[0] for a pop in M, or word[1] when the same hart's previous pop is in W; it commits a pop
  // in W with ctq_pop (one per cycle across the harts).
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        dest;   // the hart is a destination of the current transfer (no abort)
    logic [1:0]  avail;  // avail[i]: word[i] is valid for this hart
    word_t [1:0] word;   // the hart's next two context words
  } ctq_peek_t;

  // Fast-page response (context-queue responder -> load-store unit). Requests are rb_req_t with
  // the requesting hart. Each response names its hart: responses to one hart come in that hart's
  // request order, responses to different harts in any order (a pop waiting on an empty queue
  // never delays another hart's request).
  typedef struct packed {
    hart_id_t hart;
    word_t    rdata;
    logic     error;
  } fp_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Retire interface: one record per retired instruction or taken trap, per core.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    hart_id_t   hart;
    addr_t      pc;
    word_t      insn;       // raw instruction; a compressed one in bits [15:0]
    logic       rd_we;
    logic [4:0] rd;
    word_t      rd_wdata;
    logic       mem_valid;
    logic       mem_write;
    addr_t      mem_addr;
    word_t      mem_wdata;  // store data, aligned to bit 0
    logic [3:0] mem_be;     // bytes accessed, aligned to bit 0
    logic       trap;       // the instruction did not retire; a trap was taken instead
    word_t      cause;      // mcause value when trap is set
    logic [1:0] priv;       // privilege of the instruction, or before the trap (3 M, 0 U)
    word_t      tval;       // mtval written by the trap (0 for an interrupt)
    // Rollback record (Cfg.recovery): trap = 1, pc = checkpoint PC, cause = trigger code and
    // tval = the number of the hart's records since the checkpoint that the rollback undoes.
    logic       rollback;
  } retire_t;

  // ---------------------------------------------------------------------------------------------
  // Debug access port, one per hart. Register and CSR access works only while the hart is halted;
  // a request on a running hart completes with acc_error.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumTriggers = 4;

  typedef struct packed {
    logic        halt_req;    // level: halt at the next instruction boundary
    logic        resume_req;  // pulse: leave debug halt
    logic        step;        // level: after resume, retire one instruction and halt again
    logic        acc_valid;   // pulse: start an abstract access
    logic        acc_write;
    logic        acc_csr;     // 0: GPR (acc_addr[4:0]), 1: CSR (acc_addr[11:0]); 0x7B1 = DPC
    logic [11:0] acc_addr;
    word_t       acc_wdata;
  } dbg_req_t;

  typedef struct packed {
    logic       halted;
    logic       acc_done;    // pulse: access finished
    logic       acc_error;
    word_t      acc_rdata;
    logic [2:0] halt_cause;  // debug cause: 1 ebreak, 2 trigger, 3 halt request, 4 step
  } dbg_rsp_t;

  // Trace action of a trigger (instruction trace, Cfg.trace). A trigger with a start or stop
  // action has no core action: the debug module clears its exec, load and store bits towards
  // the core, and the trace unit matches it on the retire records.
  typedef enum logic [1:0] {
    TRIG_TRACE_NONE  = 2'd0,
    TRIG_TRACE_START = 2'd1,
    TRIG_TRACE_STOP  = 2'd2,
    TRIG_TRACE_RSVD  = 2'd3   // no action
  } trig_trace_e;

  typedef struct packed {
    logic        exec;         // match instruction fetch address
    logic        load;         // match load address
    logic        store;        // match store address
    logic        action_halt;  // 1: enter debug halt, 0: breakpoint exception
    addr_t       addr;
    addr_t       mask;         // bits set in mask are ignored in the compare
    trig_trace_e trace_act;    // trace action (the cores ignore it)
  } dbg_trigger_t;

  // ---------------------------------------------------------------------------------------------
  // Run control of one compute hart (run controller -> compute core) and its status.
  // Restart sequence: the run controller bumps epoch and raises quiesce_req; the core gates
  // fetch, flushes the hart, cancels its ungranted requests, lets granted TCM accesses finish and
  // committed stores drain, then raises quiesced. The run controller then pulses restart for one
  // cycle with restart_pc; the core clears the hart's CSRs and registers and starts at restart_pc
  // when run is set.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic   run;          // fetch enable; a set bit wakes the hart on the next cycle
    logic   quiesce_req;
    logic   restart;      // one-cycle pulse while quiesced
    addr_t  restart_pc;
    epoch_t epoch;
    logic   rollback;     // one-cycle pulse: ROLLBACK command (Cfg.recovery)
  } rc_ctrl_t;

  typedef struct packed {
    logic running;   // fetching or executing
    logic sleeping;  // in WFI
    logic parked;    // waiting on a parked load
    logic quiesced;  // no instruction in flight, no request outstanding
    logic halted;    // debug halt
  } rc_status_t;

  // ---------------------------------------------------------------------------------------------
  // Interrupt lines to one hart. Local interrupts occupy mip/mie bits 16 and up.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        meip;
    logic        mtip;
    logic        msip;
    logic [15:0] local_irq;  // bit i drives mip[16+i]
  } hart_irq_t;

  // Local interrupt bits of the control core (index into local_irq).
  localparam int unsigned CcLocalEmu = 0;  // error record or threshold (firmware first)
  localparam int unsigned CcLocalCtqDone = 1;  // context transfer complete
  localparam int unsigned CcLocalBusErr = 2;  // store bus error of the control core
  localparam int unsigned CcLocalRunctl = 3;  // restart complete or quiesce timeout
  localparam int unsigned CcLocalWdtBase = 4;  // watchdog timeout of hart h at bit 3 + h

  // Local interrupt bits of a compute hart.
  localparam int unsigned CmpLocalCtq = 0;  // context hand-over: first word valid
  localparam int unsigned CmpLocalBusErr = 1;  // store bus error (imprecise)

  // ---------------------------------------------------------------------------------------------
  // Memory self-test request and response of a RAM array's collar (idscp_mbist_pkg, Cfg.mbist)
  // ---------------------------------------------------------------------------------------------
  typedef idscp_mbist_pkg::mbist_req_t mbist_req_t;
  typedef idscp_mbist_pkg::mbist_rsp_t mbist_rsp_t;

endpackage
