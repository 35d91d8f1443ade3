Control core (idscp_cc_core)
============================

The control core is hart 0 of the complex: an RV32EMC processor with Zicsr and Zifencei, machine
and user modes, four PMP regions, a debug access port with triggers, and every flop triplicated.
Folder ``rtl/ctrl_core``, module prefix ``idscp_cc_``, file list ``rtl/ctrl_core.f``.

Interface and behaviour
-----------------------

Parameter
~~~~~~~~~

``Cfg`` (``idscp_cfg_pkg::cfg_t``, default ``CfgServerMain``). The core uses ``itcm_bytes`` and
``dtcm_bytes`` (range checks) and ``pmp_regions`` (must be 4). ``cfg_check(Cfg)`` is asserted at
elaboration.

Ports
~~~~~

All types come from ``idscp_pkg``. Every request is a valid/ready pair: once valid is high the
payload is stable until the grant (valid and ready in the same cycle). Responses are valid-only
and never back-pressured. All request valids and payloads are driven from flops (no
combinational path from any input to any request output).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Behaviour
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock; asynchronous active-low reset.
   * - ``boot_addr_i`` (addr_t)
     - in
     - Reset vector strap, sampled in every cycle until the release (see Reset).
   * - ``fetch_enable_i``
     - in
     - Boot release. The core does not fetch until it has seen this high once; the release
       is sticky until reset.
   * - ``itcm_req_valid_o/_ready_i/_o`` (tcm_req_t), ``itcm_rsp_valid_i/_i`` (tcm_rsp_t)
     - out/in
     - Instruction fetch from the ITCM: master ``TCM_MST_CC``, hart 0, op ``TCM_OP_READ``,
       ``be`` all ones, tag 0, 8-byte aligned address. Response exactly ``TcmRspLatency`` (2)
       cycles after the grant; ``error`` or ``poison`` marks the whole block as faulted. Up
       to seven requests outstanding (four in practice with the 2-cycle latency). Raw copy
       ``itcm_raw_*`` one cycle after the grant (TCM ports: raw word, syndrome flag and
       replay).
   * - ``imem_req_valid_o/_ready_i/_o`` (mem_req_t), ``imem_rsp_valid_i/_i`` (mem_rsp_t)
     - out/in
     - Uncached external fetch (boot ROM): src ``MEM_SRC_CC_I``, hart 0, epoch 0, tag 0,
       single beat (``burst`` 0), ``size`` 3, 8-byte aligned address, ``instr`` 1,
       ``privileged`` = current mode is M. Variable latency, responses in request order; up
       to seven outstanding. ``error``/``poison`` faults the block.
   * - ``dtcm_req_valid_o/_ready_i/_o``, ``dtcm_rsp_valid_i/_i``
     - out/in
     - Data access to ITCM and DTCM (the TCM subsystem routes by address): master
       ``TCM_MST_CC``, hart 0, op ``TCM_OP_READ`` or ``TCM_OP_WRITE``, exact byte address,
       ``be`` = the accessed bytes at lane ``addr[2:0]``, ``wdata`` = the store value
       replicated over all lanes (byte x8, halfword x4, word x2), tag 0. Same timing as the
       instruction TCM port, raw copy ``dtcm_raw_*`` included. Response data is lane-aligned; the word is taken from
       ``rdata[32*addr[2] +: 32]``. At most two requests are outstanding on this port (one
       granted in each of the last two cycles). A read may be requested for a load that then
       does not execute (early load, see Pipeline); its response is discarded, and a TCM read
       has no side effect other than the error logging of the TCM itself.
   * - ``dmem_req_*``, ``dmem_rsp_*``
     - out/in
     - External uncached data: src ``MEM_SRC_CC_D``, hart 0, epoch 0, tag 0, exact address,
       single beat, ``size`` = log2 bytes (0..2), ``write``, ``wdata`` replicated as above,
       ``wstrb`` = byte enables at ``addr[2:0]`` (0 for reads), ``privileged`` = effective
       data privilege is M, ``instr`` 0. A store waits for its write acknowledge.
   * - ``rbs_req_*``, ``rbs_rsp_*`` (rb_req_t/rb_rsp_t); ``rbp_req_*``, ``rbp_rsp_*``
     - out/in
     - Shared and private register segments: master ``RB_MST_CC``, hart 0, exact address,
       ``write``, ``strb`` = accessed bytes at ``addr[1:0]``, ``wdata`` replicated. Response
       one or more cycles after the grant, in request order per port; ``rdata`` is the 32-bit
       word containing the access. Stores are posted: up to six stores granted and not yet
       answered per port, plus one load or store of writeback behind them; requests may be
       granted back to back (one per cycle). See Data accesses and ordering.
   * - ``irq_i`` (hart_irq_t)
     - in
     - Level interrupt lines, registered once inside (mip follows one cycle later):
       ``meip`` -> mip[11], ``mtip`` -> mip[7], ``msip`` -> mip[3], ``local_irq[i]`` ->
       mip[16+i].
   * - ``mtime_i`` (64 bit)
     - in
     - Value returned by ``time``/``timeh`` (combinational).
   * - ``dbg_req_i`` (dbg_req_t), ``dbg_rsp_o`` (dbg_rsp_t), ``dbg_trig_i`` (dbg_trigger_t x4)
     - in/out
     - Debug access port and triggers, see Debug. The abstract-access fields of ``dbg_req_i``
       (``acc_valid``, ``acc_write``, ``acc_csr``, ``acc_addr``, ``acc_wdata``) are registered
       at the port; the command and write data need to be valid only with the ``acc_valid``
       pulse.
   * - ``retire_o`` (retire_t)
     - out
     - One record per retired instruction or taken trap, driven from flops one cycle after
       the commit, see Retire record.
   * - ``bus_err_o``
     - out
     - One cycle per posted register-bus store answered with an error (imprecise store bus
       error), from a flop: the cycle after the response, later by one cycle for each other
       error pulse still pending. Connected to INTC ``bus_err_i[0]`` (BUSERR bit 0, local
       interrupt ``CcLocalBusErr``).
   * - ``err_o`` (err_event_t)
     - out
     - Voter disagreement event: ``valid`` in the cycle after any triplicated register
       disagreed (registered one cycle), ``src`` ``ERR_SRC_CC_VOTER``, ``sev``
       ``SEV_CORRECTED``, hart 0, ``addr`` 0, ``syndrome`` 0.
   * - ``voter_count_o`` (32 bit)
     - out
     - Saturating count of cycles with ``err_o.valid`` (increments one cycle after the event,
       i.e. two cycles after the disagreement); also CSR ``mvoterr`` (0xFC0).

Address decode
~~~~~~~~~~~~~~

Data accesses (``idscp_pkg::decode_region`` of the byte address): ITCM with offset below
``itcm_bytes`` and DTCM with offset below ``dtcm_bytes`` -> data TCM port; SHARED -> ``rbs``;
PRIVATE -> ``rbp``; EXTERNAL -> ``dmem``; AXI subordinate registers, fast page, hole and TCM
offsets past the configured size -> load access fault (cause 5) or store access fault (cause 7),
no request. Fetch: ITCM (within ``itcm_bytes``) -> ``itcm``; EXTERNAL -> ``imem``; anything else ->
instruction access fault (cause 1), no request.

Data accesses and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Full-word TCM stores are posted. A ``sw`` to the ITCM or DTCM that passes every check of
  writeback retires in its first writeback cycle and moves to a one-entry store buffer (in
  ``idscp_cc_lsu``), which presents it on the data TCM port from the next cycle on; its
  response is discarded. The TCM writes a full 32-bit lane with fresh check bits and answers
  only read-modify-write lanes (sub-word stores onto an uncorrectable word) and compute
  firewall hits with an error; the firewall does not apply to the control core and addresses
  past the configured TCM size are decoded before any request. A posted TCM store therefore
  cannot fail. The store waits in its first writeback cycle while the buffer is occupied and
  not granted in that cycle, or while a register-bus store is buffered or outstanding (see
  below).
* Register-bus stores are posted. A store of any size to the shared (``rbs``) or private
  (``rbp``) register segment that passes every check of writeback retires in its first
  writeback cycle and moves to a one-entry register-bus store buffer (``u_rb_q``), which
  presents it on its port from the next cycle on. Per port a counter (``u_rbs_cnt_q``,
  ``u_rbp_cnt_q``) holds the number of posted stores granted and not yet answered, at most
  ``idscp_cc_pkg::RbPostDepth`` (6); the buffer is not presented while its port is at the
  limit. The fabric answers the requests of one requester in order, so the first responses
  on a port are those of its posted stores; they are consumed by the counter and discarded.
  With a ready fabric a sequence of stores to one port issues one per cycle (the buffer is
  refilled in the cycle it is granted) and retires one per cycle. The store waits in its
  first writeback cycle while the buffer holds a store that is not granted in that cycle.
* Error of a posted register-bus store: the store has retired, so the error is imprecise. No
  trap is taken, ``mtval``/``mepc`` are not written and the register is not written by the
  block (the fabric's decision). Each such response is counted (``u_err_pend_q``, a pending
  count of both ports, since both may answer with an error in the same cycle) and produces
  exactly one cycle of ``bus_err_o``, registered: the response in cycle c gives ``bus_err_o``
  in cycle c + 1, or later by one cycle per other error pulse still pending. In the complex,
  ``bus_err_o`` sets INTC BUSERR bit 0, which drives local interrupt ``CcLocalBusErr`` (mip
  bit 18) of the control core until software clears the bit (W1C). Loads of every port,
  external stores and sub-word TCM stores are not posted: they wait for their response and a
  response error is a precise load or store access fault, as before.
* Program order on one port: the buffered TCM store is presented before any later TCM
  access of writeback; the TCM performs requests of one port in grant order, so a later load
  of the same word reads the stored value without forwarding. A later load or store of
  writeback on a register-bus port is presented behind the posted stores of that port (once
  the buffer is empty) without waiting for their responses; its response is the first that
  arrives when the port's counter is zero, so a load reads the value of the last store before
  it.
* Program order across ports:

  * An access to a register segment or to external memory is presented only when no posted
    TCM store is buffered or in flight, and the buffered register-bus store only then as
    well.
  * An access to one register segment (and the buffered store for it) is presented only when
    the other register segment has no posted store buffered or outstanding; an external
    access only when neither has. Device accesses of different ports are thus performed in
    program order, loads included.
  * A TCM store, posted or not, is accepted only when no register-bus store is buffered or
    outstanding. Stores are therefore performed in program order on every port: a store to
    the TCM (for instance a flag for another hart) is never performed before an earlier
    register store has been answered.
  * TCM loads (early or from writeback) do not wait for posted register-bus stores: a TCM
    load after a register store may be performed before that store. A program that needs a
    TCM load to observe an effect of an earlier register store (a block writing the TCM in
    reaction to the store) issues a ``FENCE`` between them, or reads a register of the same
    port first.

* ``FENCE`` (any pred/succ) and ``FENCE.I`` complete only when no posted store is buffered
  or in flight on any port (TCM store buffer and its response, register-bus buffer and both
  counters). ``FENCE`` thus makes every earlier store performed. The ``bus_err_o`` pulse of
  an erroring earlier store is emitted at the latest in the cycle the ``FENCE`` completes
  (one cycle later per other error pulse pending); the interrupt follows with the latency of
  the interrupt controller (BUSERR one cycle after the pulse) and of the ``irq_i`` register,
  so software that must see it before going on reads INTC BUSERR after the ``FENCE`` (a
  shared-segment load, ordered behind it). ``FENCE.I`` additionally makes the refetch through
  the instruction port read stored code.
* Not waiting for posted stores: interrupt and exception entry, MRET, WFI, CSR accesses and a
  debug halt (the posted stores complete on their own while the core is halted or runs the
  handler). A reset discards them with the rest of the core state (the fabric is reset with
  the core).
* Early TCM loads: a load whose address (computed in decode) is an aligned address inside the
  configured ITCM or DTCM requests its read from a request register loaded when it moves to
  execute (see Pipeline). The read is presented only when writeback holds no older access
  that is not yet granted and no access to another port, and no TCM store is buffered, so it
  is performed in program order with the TCM accesses. Checks (PMP, triggers, interrupts,
  debug) are still made in writeback; a load that traps or is flushed after its read was
  presented has its response discarded (PMP-denied TCM data never reaches a register).
* The data TCM port may carry a request in the same cycle as a register-bus port (a posted
  register store next to a TCM access); at most one of the register-bus and external ports
  carries a request in a cycle.

TCM ports: raw word, syndrome flag and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the interface of the second pipeline design (status at the end of this section). The
control core's two TCM ports (``cci`` for fetch, ``ccd`` for data) carry, besides the response
of Ports, an early copy of the word read:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Behaviour
   * - ``itcm_raw_valid_i``, ``itcm_raw_rdata_i`` (64 bit), ``itcm_raw_syn_i``
     - in
     - Cycle g + 1 (g = grant cycle): the row as read from the RAM, before correction,
       lane-aligned as ``rdata``; ``syn`` = 1 when the syndrome of either lane is non-zero.
       ``valid`` is 1 for every granted request that reads a RAM and 0 for the error answers
       (address decode), which have no raw word. Not from flops (RAM output, one syndrome
       tree); the core registers it or uses it within about 1 ns.
   * - ``dtcm_raw_valid_i``, ``dtcm_raw_rdata_i`` (64 bit), ``dtcm_raw_syn_i``
     - in
     - The same for the data port: cycle g + 1, ``syn`` = 1 when the syndrome of the word the
       request enables (any byte enabled in the lane) is non-zero; 0 for writes.
   * - ``itcm_rsp_*``, ``dtcm_rsp_*``
     - in
     - Unchanged: cycle g + 2, corrected word, ``error``/``poison``, from flops. The SECDED
       event of a corrected or uncorrectable word is logged by the TCM as before (one event per
       read, at g + 2).

Rules of use:

* The raw word is used speculatively: a fetch block fills its queue entry at g + 1, a TCM load
  result is bypassed to decode at g + 1.
* When ``syn`` is 1, the instruction (fetch) or the load (data) is replayed with the corrected
  word of g + 2: no instruction decoded from a raw block with ``syn`` set leaves decode, and no
  value of a load with ``syn`` set is written to a register, retired, used by an executed
  instruction or stored; the load's retire record and register write carry the corrected word.
  A replay costs at most 3 cycles over the same sequence without the error.
* A double-bit error (``poison`` at g + 2) is, as before, an instruction access fault when the
  instruction executes and a precise load access fault for a load (``mtval`` = address, rd not
  written); the speculatively used raw word never commits, retires or reaches a store.
* The compute ports (``cmpi``, ``cmpd``) and ``ext`` are unchanged (response only at g + 2).

Redirect rules (second pipeline design, as built):

* Sources, oldest first: writeback (trap, interrupt, MRET, FENCE.I, CSR write, debug halt,
  resume, end of a single step, halt after a multiply/divide; a load replay whose corrected
  response has ``error`` or ``poison`` takes its trap), execute (branch or jump outcome that
  differs from fetch's prediction: taken for JAL and backward conditional branches, not taken
  for forward ones; JALR always), fetch's predecode (JAL and backward conditional branch,
  predicted taken). Writeback wins over execute in the same cycle; neither reaches fetch in
  its own cycle, so a prediction of that cycle is overridden one cycle later.
* A writeback or execute redirect in cycle t flushes the younger stages in cycle t: decode
  (not loaded into execute) and, for writeback, execute. Fetch registers the redirect at the
  end of t (``u_fetch.u_redir_q``, target ``u_fetch.u_redir_pc_q``). In t + 1:

  * the request for the target's block is presented from that register (the fetch address
    multiplexer selects it), on the port of the target's region, regardless of the stale
    queue's counts and of requests of the old stream outstanding on the other port; a request
    of the old stream presented and not granted in t (``u_fetch.u_req_wait_q``) or deferred
    earlier (``u_fetch.u_defer_q``) stays presented until its grant (valid/ready rule), is
    dropped when it returns, and the target's request follows in the cycle after that grant;
  * the instruction buffer's contents are stale: ``ir_valid`` to decode is low, decode takes
    nothing; a prediction is not made;
  * at the end of t + 1 the queue's pointers and counts restart (a grant of t + 1 for the
    target allocates the first entry), every fill and response of the old stream is dropped
    (per-port drop counts: all requests outstanding after t + 1 except a grant for the
    target), the buffer is emptied and the decode pc takes the target.

  A second writeback or execute redirect in t + 1 is registered in turn and applied in t + 2.
  No fetch-side register takes its next value from a same-cycle writeback or execute decision:
  the fetch address, the queue's counts, pointers and entries, the drop counts and the decode
  pc take a writeback or execute redirect only through ``u_redir_q``. Decode's take of the
  buffer's head is not gated by the same-cycle redirect either (an entry taken then is dropped
  with the buffer in t + 1); the buffer's control register takes decode's take, which waits
  for execute (``ex_ready``), the one path of the writeback completion chain into fetch.
* The instruction buffer (two entries) is the instruction queue of the design: the aligner
  writes it while it had a free entry at the start of the cycle (its registered count is the
  credit), so fetch runs ahead of decode by the buffer and the fetch queue: ITCM blocks are
  requested while fewer than two (``idscp_cc_pkg::FetchItcmAhead``) are allocated, external
  blocks while fewer than four (``FetchQueueDepth``). Two ITCM blocks keep the aligner fed (the
  raw word arrives in the cycle after the grant); more would only add fetches that a redirect
  drops, on the control core's ITCM port, which the TCM arbiter serves before the compute
  core's instruction port (see Performance, context broadcast).
* Predecode: as the aligner writes an instruction into the instruction buffer, it marks it
  predicted taken (``ir.predicted``) when it is ``jal``, ``c.j`` or ``c.jal``, or a
  conditional branch (``beq`` .. ``bgeu`` opcode, ``c.beqz``, ``c.bnez``) whose offset is
  negative (sign bit of the instruction), and neither of its granules faulted; the test uses
  the instruction bits beside the RVC expansion (opcode and sign bit only: an illegal encoding
  with that opcode, such as a JAL naming x16 or a branch with funct3 2, is predicted too).
  In the first cycle a predicted instruction is the buffer's head (the instruction decode
  sees) and no registered redirect is applied, fetch restarts at its target, pc + imm (the J
  or B immediate of the expanded instruction, fetch's own adder), in that cycle: the fetch
  address (or, with a request presented and not granted, the deferred request as above), the
  queue's counts and the decode pc take the target at the end of the cycle, a grant of that
  cycle is dropped, the jump stays at the buffer's head (marked, ``ib_ctl.pred``, so it is
  predicted once) and a younger buffer entry is dropped. The prediction does not wait for
  decode to take the jump. Forward branches and JALR are predicted not taken.
* Decode confirms: the decoder's prediction rule (JAL, or a branch with a negative immediate)
  holds exactly for the instructions fetch marked, illegal ones excepted (assertions
  ``PredictEveryJump``, ``PredictOnlyJumps`` of ``idscp_cc_id``); decode carries the mark to
  execute (``idex.predicted``). Execute corrects: in its first execute cycle an instruction
  whose outcome (taken for a taken branch or a jump, not taken otherwise, an illegal
  instruction included) differs from the mark redirects to the target or to pc + length, as
  above.
* Responses of requests outstanding at a restart are dropped (per-port counts).

Cycle aims of this design (measured by ``make test TESTS=cc_directed``, table of Performance,
ideal responders, from the ITCM; the figures reached are in Performance): a TCM load and its
dependent ALU instruction at most 3 cycles as a pair; independent TCM loads one per cycle; a
taken branch at most 4 cycles; JALR at most 4; JAL at most 3; MUL at most 10; DIV at most 35; a
replayed fetch or load (single-bit error injected in the word) at most 3 cycles more than
without the error.

Status in this revision. Built: the raw-word ports (TCM subsystem and core), the speculative
use of the raw word by loads (completion in the first writeback cycle, decode bypass) and by
fetch (queue fill at grant + 1, and the raw word straight into the aligner when the queue is
empty and its syndrome is zero), the load replay (one cycle) and the fetch hold of a pending
block (its entry waits one cycle for the corrected word), the radix-16 multiply, the split of
the writeback stage (decision, data access) and of the fetch stage (requests, queue), the
two-entry instruction buffer written under its registered credit, the registered redirect of
writeback and execute and the predecode with fetch's own target adder (rules above). A raw
ITCM word or a raw data word without a valid copy (an error answer) is treated like one with a
non-zero syndrome.

Reset and boot
~~~~~~~~~~~~~~

After reset the core is in M mode, all CSRs at their reset values, the pipeline empty and no
request valid. While ``fetch_enable_i`` has not been high since reset the core samples
``boot_addr_i`` every cycle and does nothing else. In the first cycle with ``fetch_enable_i``
high the last sampled value is the start pc (bit 0 ignored); fetch requests start in the next
cycle. A debug halt request is honoured once the boot release has been seen (see Debug).

Instruction set
~~~~~~~~~~~~~~~

RV32E (x0..x15): any encoding that names x16..x31 in a used register field is an illegal
instruction. M (all eight operations, iterative, RISC-V results for division by zero: quotient
all ones, remainder = dividend; signed overflow: quotient -2^31, remainder 0). C: every RV32C
encoding valid without F/D; reserved encodings (all-zero, ``c.addi4spn`` with zero immediate,
``c.addi16sp``/``c.lui`` with zero immediate, ``c.lwsp`` with rd=0, ``c.jr`` with rs1=0, shift
amounts with bit 5 set, RV64 ``c.subw``/``c.addw`` and the reserved quadrant-1 codes) and all
floating-point compressed loads/stores are illegal. HINT encodings execute as no-ops. Zicsr;
Zifencei (``FENCE.I`` flushes the fetch queue and refetches the next instruction). ``FENCE``
(any pred/succ) waits in writeback until every posted store is answered (see Data accesses and
ordering). The A
extension opcode is illegal. ``ECALL``, ``EBREAK``, ``MRET``, ``WFI`` must match their exact
encodings (``SRET``, ``DRET`` and others are illegal). ``mtval`` of an illegal instruction is the
instruction as fetched (a compressed one zero-extended from 16 bits).

Privilege and CSRs
~~~~~~~~~~~~~~~~~~

Modes M (3) and U (0). A CSR instruction is illegal when the CSR does not exist, when
``addr[9:8]`` is above the current mode (U mode reaches only the user counters), when a user
counter is read in U mode with its ``mcounteren`` bit clear, or when it writes a CSR with
``addr[11:10] == 3`` (read-only). CSRRS/CSRRC with rs1 = x0 and CSRRSI/CSRRCI with uimm = 0 do
not write (so they may read read-only CSRs); CSRRW/CSRRWI always write. ``dcsr`` and ``dpc`` are
not accessible to instructions (illegal). Every CSR instruction that writes is followed by a
refetch of the next instruction, so the new value applies to all later instructions including
their fetch.

.. list-table::
   :header-rows: 1

   * - CSR
     - Reset
     - Behaviour (WARL: written value legalized as stated)
   * - mstatus 0x300
     - 0
     - MIE[3], MPIE[7], MPP[12:11], MPRV[17] writable, other bits 0. MPP: writing 3 gives M,
       any other value gives U.
   * - misa 0x301
     - 0x40101014
     - Writes ignored (RV32 E C M U).
   * - mie 0x304
     - 0
     - Bits 3, 7, 11, 16..31 writable, and bit 13 (LCOFIE) with ``Cfg.zihpm``; others 0.
   * - mtvec 0x305
     - 0
     - BASE[31:2] writable; MODE bit 0 writable (0 direct, 1 vectored), bit 1 reads 0 (mode 2
       becomes 0, mode 3 becomes 1). Vectored: interrupts go to BASE + 4 x cause.
   * - mcounteren 0x306
     - 0
     - Bits CY[0], TM[1], IR[2] writable, others 0.
   * - mstatush 0x310
     - 0
     - Reads 0, writes ignored.
   * - mscratch 0x340, mcause 0x342, mtval 0x343
     - 0
     - All 32 bits writable.
   * - mepc 0x341
     - 0
     - Bit 0 reads 0.
   * - mip 0x344
     - 0
     - Read-only bits, writes ignored: MSIP[3], MTIP[7], MEIP[11], local[31:16] from ``irq_i``
       (registered one cycle); with ``Cfg.zihpm`` LCOFIP[13], the OR of the counters' OF bits.
   * - pmpcfg0 0x3A0
     - 0
     - Four 8-bit entries (entry i in bits 8i+7..8i): R[0], W[1], X[2], A[4:3], L[7]; bits 5,
       6 read 0; W is cleared when R is 0 (reserved combination). A locked entry (L=1) ignores
       writes until reset.
   * - pmpaddr0..3 0x3B0..0x3B3
     - 0
     - 32 bits (address bits [33:2]). Not writable when its entry is locked, or when the next
       entry is locked and in TOR mode.
   * - mcycle/mcycleh 0xB00/0xB80
     - 0
     - 64-bit, increments every cycle. A write replaces the named half; that cycle does not
       increment.
   * - minstret/minstreth 0xB02/0xB82
     - 0
     - 64-bit, increments per retired instruction (not for traps). A read returns the count of
       instructions retired before the reading one. A write replaces the named half and the
       writing instruction does not increment it.
   * - cycle/time/instret 0xC00-0xC02, cycleh/timeh/instreth 0xC80-0xC82
     - -
     - Read-only views of mcycle, ``mtime_i``, minstret; U mode needs mcounteren CY/TM/IR.
   * - mcountinhibit 0x320, mhpmevent3..31(h) 0x323-0x33F and 0x723-0x73F,
       mhpmcounter3..31(h) 0xB03-0xB1F and 0xB83-0xB9F, hpmcounter3..31(h) 0xC03-0xC1F and
       0xC83-0xC9F (``Cfg.zihpm`` only)
     - 0
     - Performance monitors (section Performance monitors). The hpmcounter views are illegal in
       U mode (mcounteren bits 3..10 read 0). Without ``zihpm`` these addresses do not exist.
   * - mvendorid, marchid, mimpid, mhartid 0xF11-0xF14
     - 0
     - Read-only 0.
   * - mvoterr 0xFC0
     - 0
     - Read-only: the saturating voter disagreement count (``voter_count_o``).
   * - dcsr 0x7B0 (debug port only)
     - 0x40000003
     - xdebugver[31:28] = 4; ebreakm[15], ebreaku[12], step[2] writable; prv[1:0] writable
       (3 gives M, other values U); cause[8:6] read-only (last halt cause).
   * - dpc 0x7B1 (debug port only)
     - 0
     - Bit 0 reads 0. Written with the resume pc at every halt.

Performance monitors
~~~~~~~~~~~~~~~~~~~~

With ``Cfg.zihpm`` (server-main) the control core has the performance-monitor registers of the
compute pipeline chapter (section Performance monitors: registers, counting, inhibit, latency,
write and overflow rules), in ``idscp_cc_hpm``, every flop an ``idscp_tmr_reg`` (its voter
disagreements join the core's voter event). The differences:

* mcycle and minstret stay in ``idscp_cc_csr`` with their rules of the CSR table; mcountinhibit
  CY and IR stop them from the write's own cycle (the writing instruction is counted as the value
  it writes says, as on a compute hart).
* mhpmeventKh has UINH (bit 28) as well as MINH (bit 30): a counter does not count an event that
  it selects in a cycle in which the core is in the inhibited mode. The mode is that of the
  selection cycle, one cycle after the event's cycle.
* U mode reads of hpmcounterK(h) are illegal instructions (mcounteren bits 3..10 read 0).
* Events, defined for the control core (the others count nothing):

  - 7, branch mispredict: a redirect from execute (a branch or jump whose outcome differs from
    the fetch prediction), in its execute cycle;
  - 8, fetch-buffer empty: a cycle in which the fetch queue presents no instruction to decode,
    while fetch is released and the core is not halted;
  - 9, issue hazard: a cycle in which decode holds a valid instruction that does not move to
    execute (an interlock on a load or CSR result, execute busy with a multiply or divide, a
    writeback stall);
  - 10, TCM arbitration loss: per TCM port of the core (instruction and data), a cycle in which
    its request is presented and not granted (0..2 a cycle);
  - 12, corrected error: an error event of severity corrected carrying hart 0 from the ITCM or a
    DTCM bank (the AXI subordinate and the debug system bus also present hart 0, so their
    corrected words count here), and each voter disagreement event of the core itself (0..4 a
    cycle).

* Latency: every event is registered once inside the core (its tap), then selected and added as
  on a compute hart: an event of cycle t is in the counter at the end of cycle t + 2 (t + 1 for
  a corrected error, whose cycle is the one in which it is presented to the error management
  unit). mip.LCOFIP is formed from the voted OF bits without a further register: OF set at the
  end of cycle t, LCOFIP reads 1 in cycle t + 1.
* The control core has no window: its firmware reads its own CSRs.

Traps and interrupts
~~~~~~~~~~~~~~~~~~~~

Traps are precise and taken in the writeback stage. Trap entry: ``mepc`` = pc of the trapping
instruction, ``mcause``, ``mtval``, ``mstatus.MPIE`` = MIE, MIE = 0, MPP = current mode, mode =
M, fetch redirected to ``mtvec`` BASE (plus 4 x cause for interrupts in vectored mode). MRET
(illegal in U mode): mode = MPP, MIE = MPIE, MPIE = 1, MPP = U, MPRV cleared when the new mode
is U; fetch continues at ``mepc``.

Checks of one instruction, highest priority first (the first that applies wins):

1. debug halt request (``dbg_req_i.halt_req``): halt before the instruction, unless the
   instruction is a multiply/divide or execute holds a multiply/divide that has started (see
   Debug: the halt then follows the multiply/divide);
2. interrupt (not while single-stepping, not while a debug halt request is present);
3. execute trigger: debug halt (cause trigger) or breakpoint exception (cause 3, mtval = pc);
4. instruction access fault (cause 1, mtval = pc, or pc + 2 when only the upper half of a
   32-bit instruction is in a faulting granule or block);
5. illegal instruction (cause 2, mtval = instruction bits), including CSR checks and MRET in U;
6. ECALL (cause 8 from U, 11 from M, mtval 0); EBREAK (debug halt with cause ebreak when
   ``dcsr.ebreakm`` (M mode) or ``dcsr.ebreaku`` (U mode) is set, else cause 3, mtval = pc);
7. load/store trigger: debug halt (cause trigger) or breakpoint exception (mtval = address);
8. misaligned load (4) / store (6), mtval = address (halfword at odd address, word not
   4-aligned);
9. access fault from the address decode or PMP: load (5) / store (7), mtval = address;
10. in the response cycle: ``error`` (or ``poison`` on TCM/memory ports) -> load access fault
    (5) or store access fault (7), mtval = address; a load does not write rd. A posted
    full-word TCM store has no response check (see Data accesses and ordering): the TCM
    never answers a full-lane write with an error. A posted register-bus store has retired
    before its response: an error response gives no trap but one ``bus_err_o`` cycle
    (imprecise, see Data accesses and ordering).

Interrupts: an interrupt i is pending when mip[i] and mie[i] are set; it is taken when the mode
is U, or the mode is M and ``mstatus.MIE`` is set. Priority among pending interrupts: MEI (11) >
MSI (3) > MTI (7) > LCOFI (13, with ``Cfg.zihpm``) > local 16, 17, ..., 31 (lowest index
first). ``mcause`` = 0x80000000 | code,
``mtval`` = 0, ``mepc`` = pc of the instruction in writeback that did not execute. An interrupt is
only taken on an instruction that has reached writeback; with an empty pipeline it waits for the
next instruction. It is not taken on a multiply/divide in writeback (whose result is finished
there): the multiply/divide completes and the interrupt is taken on the next instruction. From
the input pin: irq_i registered (1 cycle), then taken on the next instruction in writeback.

WFI (allowed in U mode, TW is 0) retires when any interrupt is pending and enabled in mie
(``mip & mie != 0``), regardless of ``mstatus.MIE``, or when a debug halt request is present, or
when single-stepping. It stays in writeback until then; an enabled interrupt is then taken on
the following instruction (``mepc`` = pc of the instruction after WFI). With no interrupt
enabled at all (``mie == 0``) nothing could end the wait, so WFI then retires at once like a
no-op (the privileged architecture allows WFI to complete for any reason).

PMP
~~~

Four entries, granularity 4 bytes. Modes OFF, TOR (entry 0 uses 0 as its lower bound: match when
``pmpaddr[i-1] <= addr[33:2] < pmpaddr[i]``), NA4 (``addr[33:2] == pmpaddr``), NAPOT (the
trailing ones of pmpaddr and the next bit select the size, 8 bytes and up). The lowest-numbered
matching entry decides: if the access is in U mode or the entry is locked, R (loads), W (stores)
or X (fetch) must be set; an unlocked entry allows any M-mode access. No match: U mode denied,
M mode allowed. Data accesses use the effective privilege: MPP when in M mode with MPRV set,
else the current mode. Fetch uses the current mode. A data access never crosses a granule
(misaligned accesses trap first), so one check per access. Fetch checks both granules of each
8-byte block when it is requested; the block is read even if denied and the denied halves
fault when executed. PMP violations are access faults (1, 5, 7) with mtval as above.

Debug
~~~~~

* ``halt_req`` (level): the core halts at the next instruction boundary. If writeback holds
  an instruction in its first cycle, that instruction is not executed and ``dpc`` = its pc. If
  writeback is empty, the core halts at once before the oldest instruction in the pipeline
  (execute, else decode, else the next pc of fetch), which is then flushed. If writeback holds
  a data access in flight, the halt follows its completion. ``dcsr.cause`` = 3 (halt request),
  ``dcsr.prv`` = current mode. ``dbg_rsp_o.halted`` is high from the cycle after the halt.
  While a halt request is present no interrupt is taken.

  A multiply/divide that has started (the unit's first cycle in execute is over) is never
  abandoned by a halt request: the request waits while execute holds one, and a
  multiply/divide in writeback completes (or takes its own exception) and the core halts after
  it, before the next instruction (``dpc`` = its next pc, or the trap vector), as after a
  single step, with cause 3. A multiply/divide still in its first execute cycle is flushed by
  the halt with nothing lost. A debugger that halts the core more often than a multiply/divide
  takes (35 cycles) therefore still sees the program advance by at least one instruction per
  halt and resume.

  Promised latency (halt_req high from cycle h on, boot release seen): ``halted`` is high in
  cycle h + 1 whenever writeback holds no data access in flight and execute no multiply/divide
  that has started (any other instruction mix, including a fetch that has not returned); with a
  data access in flight, in the cycle after the access completes and the next boundary is
  reached, i.e. h + 4 at most for a TCM access without back-pressure; with a started
  multiply/divide in execute, in the cycle after it completes in writeback, i.e. h + 35 at most
  (it has spent at least one of its 35 execute cycles) unless an access ahead of it holds
  writeback longer. Register-bus loads and external accesses add their response latency (a
  register-bus load behind posted stores also theirs); posted stores do not delay a halt (they
  are not in writeback and complete while the core is halted). A WFI waiting in writeback
  completes at once on a halt request; a WFI in its first writeback cycle is halted before
  (``dpc`` = its pc), or, while execute holds a busy multiply/divide (the request waits), enters
  its wait and completes in the next cycle. Checked by ``cc_directed`` (halts at irregular
  points of six TCM programs and at every 20 cycles after each resume in the multiply/divide
  program, both configurations: latency, cause and ``dpc`` equal to the reference model's next
  pc each time, a latency over 4 cycles only right after a multiply/divide and at most 35; the
  programs then complete and match the model) and at the top level by ``top_dbg_muldiv``.
* ``resume_req`` (pulse, only while halted): the core leaves halt, mode = ``dcsr.prv``,
  fetch restarts at ``dpc``. ``halted`` falls in the next cycle. If ``dbg_req_i.step`` or
  ``dcsr.step`` is set at the resume, exactly one instruction then retires (or traps) with
  interrupts disabled, and the core halts again with cause 4 (step) and ``dpc`` = the next pc
  (branch target, ``mepc`` after MRET, trap vector after a trap).
* EBREAK with ``dcsr.ebreakm``/``ebreaku`` set for the current mode: halt with cause 1 and
  ``dpc`` = pc of the EBREAK; no trap and no retire record.
* Triggers ``dbg_trig_i[i]``: an execute trigger compares the instruction pc (in decode), a
  load/store trigger the data byte address (in execute, on the address adder's sum): match when
  ``((x ^ addr) & ~mask) == 0``. The lowest-numbered matching trigger selects the action:
  ``action_halt`` = 1 halts before the instruction executes (cause 2, ``dpc`` = its pc), else
  breakpoint exception (cause 3). The match travels with the instruction to writeback, which
  takes the action in its first cycle; a trigger written while the core runs applies to the
  instructions that leave decode (execute trigger) or execute (load/store trigger) after the
  write. Triggers are active in both modes.
* Abstract access (``acc_valid`` pulse): only while halted. GPR access uses ``acc_addr[4:0]``
  (x0 reads 0, writes to x0 are ignored, x16..x31 -> error); CSR access uses ``acc_addr[11:0]``
  with machine privilege and reaches ``dcsr``/``dpc`` as well; a nonexistent CSR or a write to a
  read-only CSR -> error. The request (``acc_valid`` with its command and write data) is
  registered at the port and served in the next cycle; ``acc_done`` pulses two cycles after
  ``acc_valid`` (``acc_valid`` in cycle t, access in t + 1, ``acc_done`` in t + 2, as on the
  compute harts), with ``acc_rdata`` (0 on error) and ``acc_error``; a write takes effect at
  the same time. The access is served if the core is halted in cycle t + 1: a ``resume_req``
  in cycle t itself would end the halt first and the access would end with ``acc_error``; the
  debug module cannot send both in one cycle (each takes its own APB write). While running,
  every access completes the same way with ``acc_error`` = 1. Registering the request keeps
  the port off the CSR address multiplexer and legality check, which the instruction in
  writeback shares and which feed the completion chain into fetch (see Timing). Checked by
  ``cc_directed`` (``acc_done`` low one cycle and high two cycles after ``acc_valid`` at every
  dpc read after a halt, with the command driven only during the pulse) and through the debug
  module by ``top_dbg``.
* A halt entry is not a trap: no retire record, no CSR other than ``dpc``/``dcsr`` changes.

Retire record
~~~~~~~~~~~~~

``retire_o`` is driven from flops. ``retire_o.valid`` is high for one cycle once per retired
instruction and once per taken trap, in program order, hart 0: in the cycle after the clock edge
at which the instruction completed in writeback (wrote rd, performed its CSR access, or received
its data response) or the trap was taken. The record is therefore stable for the whole cycle
and has no combinational path from any input (data response, grant, debug request). The other
fields are meaningful only while ``valid`` is high (they hold the last record otherwise).

* Retired instruction: ``pc``, ``insn`` (as fetched; compressed in bits [15:0], upper 0),
  ``rd_we`` (1 when rd != x0 is written), ``rd``, ``rd_wdata``, ``mem_valid`` (load or store),
  ``mem_write``, ``mem_addr`` (byte address), ``mem_wdata`` (store value masked to its size,
  bit 0 aligned, 0 for loads), ``mem_be`` (0001/0011/1111), ``trap`` 0, ``cause`` 0, ``priv``
  the privilege the instruction executed in (3 machine, 0 user; MRET: machine), ``tval`` 0.
  ``priv`` and ``tval`` are stored only with ``Cfg.trace`` (a triplicated register of their
  own); without it both are 0.
* Taken trap (exception or interrupt): ``pc`` = ``mepc``, ``insn`` = the instruction bits (0 for
  an instruction access fault on the first half; for a fault on the second half, bits [15:0] are
  the first half and bits [31:16] are undefined), ``trap`` 1, ``cause`` = ``mcause``, ``priv``
  the privilege before the trap, ``tval`` = the ``mtval`` written (0 for an interrupt), no register
  or memory fields.
* Debug halt entry: no record.

Voter disagreement counter
~~~~~~~~~~~~~~~~~~~~~~~~~~

In every cycle the disagreement flags of all triplicated registers are ORed; the result is
registered (``err_o.valid`` one cycle later) and, when that registered event is set, the 32-bit
counter increments (saturating at 0xFFFFFFFF). One single-copy upset forced for one cycle
therefore gives exactly one ``err_o.valid`` cycle and one count, and does not change any
architectural result (it is scrubbed at the next edge).

Triplicated registers (upset injection)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There is no flop in ``rtl/ctrl_core`` other than ``idscp_tmr_reg`` instances: ``make lint``
fails on any ``always_ff`` in the folder, and ``make elab`` (target ``elab-tmr``) synthesizes and
flattens the core with Yosys in both configurations and fails unless every flop of the netlist is
one of the three copies of an ``idscp_tmr_reg`` bit and every bit still has three (measured on
this revision: 10167 flops, 3389 triplicated bits, in both configurations). Each instance is
named ``u_<register>_q`` and holds copies ``copy_a_q``, ``copy_b_q``, ``copy_c_q``. A test forces
``<path>.copy_b_q[bit]`` for one cycle. Instances (path below ``idscp_cc_core``, width):

.. list-table::
   :header-rows: 1

   * - Path
     - Width
     - Contents
   * - ``u_fetch.u_released_q``
     - 1
     - boot release seen
   * - ``u_fetch.u_fetch_blk_q``
     - 29
     - next fetch block address [31:3]
   * - ``u_fetch.u_queue.u_dec_pc_q``
     - 31
     - pc of the next instruction to align [31:1]
   * - ``u_fetch.u_defer_q``
     - 1
     - a restart waits for a presented request
   * - ``u_fetch.u_redir_q``, ``u_fetch.u_redir_pc_q``
     - 1, 31
     - a writeback or execute redirect of the last cycle, applied now; its target [31:1]
   * - ``u_fetch.u_req_wait_q``
     - 1
     - a fetch request was presented and not granted in the last cycle
   * - ``u_fetch.u_queue.u_rd_ptr_q``, ``u_alloc_ptr_q``, ``u_fill_ptr_q``
     - 2 each
     - fetch queue pointers
   * - ``u_fetch.u_queue.u_n_alloc_q``, ``u_n_fill_q``
     - 3 each
     - fetch queue counts
   * - ``u_fetch.u_out_itcm_q``, ``u_drop_itcm_q``, ``u_out_imem_q``, ``u_drop_imem_q``
     - 3 each
     - outstanding and to-be-dropped fetches per port
   * - ``u_fetch.u_itcm_due_q``, ``u_fetch.u_queue.u_fix_q``
     - 1, 1
     - an ITCM fetch was granted in the last cycle (its raw word is here); the entry filled
       last waits for its corrected word
   * - ``u_fetch.u_queue.u_ib_ctl_q``, ``u_fetch.u_queue.gen_ib[i].u_ib_q`` (i = 0, 1)
     - 4, 101 each
     - instruction buffer: {count, read entry, write entry} and the two instruction registers
   * - ``u_fetch.u_queue.gen_fq[i].u_fq_data_q``, ``u_fq_fault_q``, ``u_fq_pend_q``
       (i = 0..3)
     - 64, 2, 1
     - fetch queue entries (data, granule faults, pending its corrected word)
   * - ``u_regfile.gen_rf[i].u_rf_q`` (i = 1..15)
     - 32
     - x1..x15
   * - ``u_id.u_idex_valid_q``, ``u_id.u_idex_q``
     - 1, see ``$bits(idscp_cc_pkg::idex_t)``
     - decode/execute register
   * - ``u_ex.u_redirected_q``, ``u_ex.u_exwb_valid_q``, ``u_ex.u_exwb_q``
     - 1, 1, ``$bits(idscp_cc_pkg::exwb_t)``
     - execute state and execute/writeback register
   * - ``u_ex.u_muldiv.u_state_q``, ``u_cnt_q``, ``u_hi_q``, ``u_lo_q``, ``u_opnd_q``
     - 2, 5, 32, 32, 34
     - multiply/divide unit
   * - ``u_wb.u_mem.u_state_q``, ``u_wb.u_mem.u_port_q``, ``u_wb.u_halted_q``, ``u_wb.u_step_q``
     - 2, 2, 1, 1
     - writeback and debug state
   * - ``u_wb.u_mem.u_spec_q``, ``u_wb.u_mem.u_old_q``
     - 2, 32
     - a load of the last cycle completed with its raw TCM word, and that word's syndrome
       flag; the value its rd had before it (for the access fault of its replay)
   * - ``u_dbg_acc_valid_q``, ``u_dbg_acc_q``
     - 1, 46
     - debug access request registered at the port (valid; {write, csr, address, write
       data})
   * - ``u_wb.u_acc_done_q``, ``u_acc_error_q``, ``u_acc_rdata_q``
     - 1, 1, 32
     - debug access response
   * - ``u_lsu.u_sb_valid_q``, ``u_lsu.u_sb_q``, ``u_lsu.u_post_pipe_q``
     - 1, 64, 2
     - store buffer (valid, {address, data}) and the cycles in which a posted store's response
       is due
   * - ``u_lsu.u_ereq_valid_q``, ``u_lsu.u_ereq_flags_q``, ``u_lsu.u_ereq_q``,
       ``u_lsu.u_own_pipe_q``
     - 1, 2, 34, 2
     - early load request (valid, {drop, presented}, {address, size}) and the cycles in which
       a response for writeback is due
   * - ``u_wb.u_retire.u_ret_valid_q``, ``u_wb.u_retire.u_ret_q``
     - 1, ``$bits(idscp_cc_pkg::ret_rec_t)``
     - retire record (valid; payload without the constant fields)
   * - ``u_csr.u_priv_q``, ``u_mstatus_q``, ``u_dcsr_q``
     - 2, 5, 8
     - mode, mstatus fields {MPRV, MPP, MPIE, MIE}, dcsr fields
   * - ``u_csr.u_mtvec_q``, ``u_mepc_q``, ``u_mcause_q``, ``u_mtval_q``, ``u_mscratch_q``,
       ``u_mie_q``, ``u_dpc_q``
     - 32 each
     - machine CSRs
   * - ``u_csr.u_mcounteren_q``, ``u_pmpcfg_q``, ``u_irq_q``
     - 3, 32, 19
     - counter enables, PMP configuration, registered interrupt lines
   * - ``u_csr.gen_pmp[i].u_pmpaddr_q`` (i = 0..3)
     - 32
     - PMP addresses
   * - ``u_csr.u_mcycle_q``, ``u_csr.u_minstret_q``
     - 64 each
     - counters, without the count of the last cycle
   * - ``u_csr.u_cnt_pend_q``
     - 2
     - count of the last cycle not yet added: {an instruction retired (minstret), the cycle
       (mcycle)}
   * - ``u_err_event_q``, ``u_voter_count_q``
     - 1, 32
     - disagreement event and counter
   * - ``g_hpm.u_hpm.u_ev_core_q``, ``u_inh_q`` (``Cfg.zihpm``)
     - ``$bits(idscp_cmp_pkg::hpm_ev_t)``, 10
     - performance-monitor event taps of the core, mcountinhibit
   * - ``g_hpm.u_hpm.g_cnt[k].u_cnt_q``, ``u_setup_q``, ``u_inc_q`` (k = 0..7, counter k + 3)
     - 64, 7, 3
     - performance counters, {EVENT, MINH, UINH, OF}, selected increment

Performance
~~~~~~~~~~~

Cycles per instruction (or per group, where a group is named) from the ITCM with ideal
responders (TCM grant in every cycle, register segment answering one cycle after the grant),
measured by ``cc_directed`` with ``make test TESTS=cc_directed``: each measurement program
retires 16 instances of its class between two marker instructions, and the test prints
(cycles between the markers' retire records - 1) / 16 as "cycles per instruction class" in
``build/unit/cc_directed_<config>/run.log``. Both configurations give the same figures. The
"before" column was measured with the same test on the core before the raw TCM word and the
radix-16 multiply (corrected TCM word only, loads and fetch blocks taken at grant + 2); "aim"
is the customer's figure for the second pipeline design.

.. list-table::
   :header-rows: 1

   * - Class
     - Before
     - This revision
     - Aim
   * - ALU (independent ``add``)
     - 1.00
     - 1.00
     - -
   * - ALU, each dependent on the previous
     - 1.00
     - 1.00
     - -
   * - load word, DTCM, independent
     - 1.50
     - 1.00
     - 1 per cycle
   * - load word, DTCM + dependent ``add`` (pair)
     - 4.00
     - 3.00
     - at most 3
   * - load, independent ``add``, dependent ``add`` (triple)
     - 4.00
     - 3.00
     - -
   * - store word, DTCM (posted)
     - 1.00
     - 1.00
     - -
   * - store byte, DTCM (not posted)
     - 4.00
     - 4.00
     - -
   * - store word + load of the same word (pair)
     - 5.00
     - 5.00
     - -
   * - load word, shared register segment
     - 3.00
     - 3.00
     - -
   * - store word, shared register segment (posted)
     - 1.00
     - 1.00
     - -
   * - conditional branch, taken, forward
     - 6.00
     - 4.00
     - at most 4
   * - conditional branch, not taken
     - 1.00
     - 1.00
     - -
   * - conditional branch, taken, backward (each the first instruction at the target of the
       one before)
     - 5.00
     - 3.00
     - at most 4
   * - loop iteration: ``addi`` + backward ``bne`` taken
     - 6.06
     - 4.06
     - -
   * - JAL
     - 5.00
     - 3.00
     - at most 3
   * - JALR
     - 6.00
     - 4.00
     - at most 4
   * - MUL
     - 35.00
     - 10.00
     - at most 10
   * - DIV
     - 35.00
     - 34.00
     - at most 35
   * - load word, DTCM + dependent ``add`` (pair), a single-bit error in the raw word of every
       load (replay)
     - -
     - 4.00
     - at most 6 (3 more than without the error)
   * - JAL, a single-bit error in the raw word of every fetch block (the target's block waits
       for its corrected word)
     - -
     - 5.00
     - at most 6 (3 more than without the error)

Notes on the figures:

* A TCM load completes in its first writeback cycle with the raw word of grant + 1 (the early
  request is granted while the load is in execute), so independent loads retire one per cycle
  and the value reaches decode's bypass one cycle earlier than the corrected response: the
  instruction right after a load executes one cycle later than without the load (pair = 3
  cycles). A replay (non-zero syndrome) adds one cycle, measured by ``cc_replay``.
* A load whose base comes from the instruction just before it (or from a load or CSR read
  still in writeback), a misaligned or non-TCM load, or a load behind WFI, FENCE or FENCE.I
  (in execute or writeback) is not requested early and takes its check, request and response
  cycles in writeback (the corrected response, no raw word). A load right behind a TCM store
  is requested early but presented after the store's request, which it follows by two cycles
  (pair of store and load = 5 cycles).
* Taken JAL and backward branches are predicted by fetch when they reach the instruction
  buffer's head (the cycle decode sees them): 2 cycles of penalty remain (request, the raw
  word one cycle after the grant straight into the aligner and the buffer: with the queue
  empty, as after every restart, the aligner takes the raw word of that cycle). JALR, forward
  taken branches and mispredicted backward branches are redirected from execute (3 cycles of
  penalty: the redirect register adds no cycle, the target's request is presented from it in
  the cycle after the redirect, as the fetch address register was loaded before). A raw word
  with a non-zero syndrome is not bypassed; its block waits one cycle in the queue for the
  corrected word (2 cycles more than the bypass). No branch target buffer (about 60
  triplicated bits per entry with its compare in the fetch address path).
* Multiply: 10 cycles in execute (setup, 8 radix-16 steps, result; a negative MULH/MULHSU
  product adds its sign cycle, 11). Divide: 34 cycles, 35 when the quotient or remainder is
  negated. CSR write, FENCE.I, MRET and traps: refetch.
* Register-bus stores retire in their first writeback cycle (posted, see Data accesses and
  ordering); with the fabric (one request per cycle, answer about 4 cycles after the grant)
  a run of stores to one port issues one per cycle, up to six responses outstanding. A
  register-bus load right behind posted stores of its port issues at once but completes
  after their responses.

Context broadcast (customer target: a 32-word broadcast to the four compute harts within 200
cycles, from the cycle the CTQ accepts the CONFIG write to the cycle the last hart fetches its
resume PC), measured by ``make test TESTS=top_ctq`` (server-main, printed as "CTQ broadcast
latency" in ``build/unit/top_ctq_server_main/run.log``; firmware ``dv/tests/cases/cc_ctq.c``
pushing the 32 words as straight-line code: groups of 2, 6, 8, 8 and 8 DTCM loads, each
followed by as many stores to PUSH; before, a loop of four loads and four stores per
iteration):

.. list-table::
   :header-rows: 1

   * - Figure
     - Blocking register stores, push loop
     - Posted register stores, straight-line pushes
   * - latency, CONFIG accepted to the last resume fetch
     - 294 cycles
     - 187 cycles
   * - hand-over interrupt at all four harts
     - +35
     - +6
   * - first / last push accepted
     - +34 / +276
     - +5 / +113
   * - cycles between pushes
     - 6 to 14
     - 1 to 17 (one per cycle inside a group; the gaps are the DTCM loads of the next group)

The target is met. Where the time goes now: the pushes end at +113, the last resume fetch is
74 cycles later. From the hand-over interrupt (+6) each compute hart needs about 180 cycles to
pop its 32 words and restore them (about 5.6 cycles per word, compute firmware
``ctq_cmp.S`` on the four-hart compute core), so the compute side, not the control core, sets
the figure: faster pushes would not shorten it, an earlier first push does. With the same
straight-line code grouped 8, 8, 8, 8 (first push at +14, hand-over at +15) the figure was 193
cycles.

Second pipeline design (this revision, the driver's ``idscp_ctq_broadcast`` and
``idscp_ctq_restore`` as linked, worst of 16 placements: each routine at 0, 2, 4 and 6 bytes
from an 8-byte boundary, ``make test TESTS=top_ctq``, server-main): worst 190 cycles (174 to
190; routine offsets 0/2 and 0/4 the worst), target met by 10 cycles. With the fetch
queue's four blocks of ITCM run-ahead the worst placement took 212 cycles (187 to 212), the
revision before the second design 188 (178 to 188). Traced with the test's per-run lines: the
control core's pushes and STATUS reads came as early as or earlier than before (pushes from +1,
groups at +1, +22, +93 and +128 for the routine at offset 0; STATUS every 18 cycles instead of
22 to 41), but the compute harts popped their 32 words at 5.2 cycles per word instead of 4.3
(first pop at +29 to +32, last at +188 to +195, against +27 to +34 and +161 to +167): the
restore routine runs from the ITCM, and each control-core redirect (two per STATUS poll: the
mispredicted loop-exit branch and the jump back) restarted a run-ahead of four blocks, most of
them dropped, on the ITCM port that the TCM arbiter serves before the compute instruction
port. With the run-ahead of ITCM code limited to two blocks (no cycle of the Performance table
changes) the compute pops and the figure are as listed.

Bring-up (two compute harts, a 4-entry queue, routines as linked, ``make test TESTS=top_ctq``,
bring-up run): 353 cycles, 283 with the revision before the second design. The per-run lines
and ``+ctq_trace`` of both revisions (seed 1) locate the 70 cycles in the refill rounds. With a
queue of four entries the push group is the whole queue, so a refill round may push only when
STATUS reads level 0. After the first push of a round (cycle p) the compute side is the same in
both revisions: each hart's waiting pop is answered at p + 2 and p + 3, the other three words
are popped at p + 9 to p + 14 (the second hart's last at p + 14), and the compute fetches wait
on the ITCM arbiter in one cycle of that window (p + 10) in both. The control core is faster
from its pushes to its STATUS read: it retires the next group's four DTCM loads in four
consecutive cycles (p + 6 to p + 9, against p + 7, p + 8, p + 10 and p + 11 before), and its
first STATUS read of the round is accepted at p + 13 instead of p + 15. That read is one cycle
before the second hart's last pop and returns level 1 (a read in the cycle of the last pop,
p + 14, still returns 1); the round then takes a second poll, 18 cycles later (the loop's
backward ``bltz`` to the stores is predicted taken and mispredicted, then the ``j`` back), and
pushes at p + 45 instead of p + 31. Six refill rounds at 14 cycles more each (84) less 12 in the
first round (its third STATUS read succeeds in both revisions; the poll period is 18 cycles
instead of 22) and 2 after the last push give the 70. With two ``nop`` before the round's first
STATUS read in ``idscp_ctq_broadcast`` (a scratch build of the bring-up firmware only) the read
is accepted at p + 15, every refill round takes one poll and 29 cycles, and the figure is 259
cycles (the test passes); with one ``nop`` (read at p + 14) it is 361; with the poll loop
unrolled once (a second STATUS read after the mispredicted branch, without the jump back) it is
332. Built only where the group is the whole queue, the ``nop`` pair leaves the server-main
images byte for byte as they are (compared; not run). The ITCM run-ahead, the ITCM arbiter and
the DTCM banks add none of the 70 cycles: the compute pops and their ITCM waits are the same in
both traces, and the DTCM loads retire sooner.

Microarchitecture
-----------------

Modules
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``idscp_cc_core``
     - Top: stage interconnect, redirect priority (writeback over execute), pc of the oldest
       instruction not in writeback (halt), debug access request register, disagreement event
       and counter, cover properties of the redirect sources.
   * - ``idscp_cc_fetch``
     - IF: the redirect register (writeback and execute redirects), fetch address and its
       multiplexer (registered redirect target), port selection, drop counters, deferred
       requests, the grant flop that marks the cycle of an ITCM block's raw word. Two
       ``idscp_cc_pmp`` instances check both granules of the block being requested.
   * - ``idscp_cc_fetch_queue``
     - 4-entry fetch queue (fill with the raw word, pending entries and their fix with the
       corrected word, the raw-word bypass of an empty queue), aligner, predecode (JAL,
       backward branch) and the prediction's target adder, decode pc, two-entry instruction
       buffer read by decode; ``idscp_cc_rvc`` expands compressed instructions.
   * - ``idscp_cc_id``
     - ID: ``idscp_cc_decoder``, register read, interlock and bypass, pc + imm and pc +
       length adders, early-load address adder (rs1 + imm) and TCM range check, check of
       fetch's prediction mark, execute-trigger compare, decode/execute register.
   * - ``idscp_cc_regfile``
     - x1..x15 as ``gen_rf[i].u_rf_q``; two decode read ports, one debug read port, one write
       port.
   * - ``idscp_cc_ex``
     - EX: ``idscp_cc_alu``, branch condition, jump targets, ``idscp_cc_muldiv`` (radix-16
       multiply, radix-2 divide), load/store trigger compare, execute/writeback register.
   * - ``idscp_cc_wb``
     - MEM/WB: completion, trap and redirect, register write, CSR access, retire record,
       debug halt/resume/step and abstract access.
   * - ``idscp_cc_wb_check``
     - Trap and debug decision of the first writeback cycle (halt request, interrupt,
       triggers, fetch fault, illegal, ECALL/EBREAK, misaligned, region and PMP faults), the
       data port and the posting of stores.
   * - ``idscp_cc_wb_mem``
     - Data-access state machine of writeback (posted stores, early loads and their raw-word
       completion, request/response, WFI and its wake, FENCE wait), the replay of a raw-word
       load, writeback's completion apart from a response and its ready for the next
       instruction (without the first-cycle decision).
   * - ``idscp_cc_retire``
     - Retire record register: captures the record at the commit edge, drives ``retire_o``;
       withdraws a raw-word load's record in its replay cycle.
   * - ``idscp_cc_lsu``
     - Data port formatting, routing and load alignment; store buffer (one posted full-word
       TCM store), register-bus store buffer (one posted register store) with the counters of
       outstanding posted stores per port and the pending bus-error count (``bus_err_o``),
       early load request register, owners of the TCM responses in flight.
   * - ``idscp_cc_csr``
     - CSR state, access check, counters, interrupt pending and priority.
   * - ``idscp_cc_hpm``
     - Performance monitors (``Cfg.zihpm``): mhpmcounter3..10, mhpmevent, mcountinhibit, event
       taps, selection and overflow.
   * - ``idscp_cc_pkg``
     - Decoded-instruction and pipeline-register structs, ALU/result/CSR/port encodings.

Pipeline and hazards
~~~~~~~~~~~~~~~~~~~~

* IF: a block request is presented from the fetch address flop when the queue has room (ITCM:
  fewer than two blocks allocated; external memory: fewer than four) and the other port has no
  live request (so responses of both ports return in program order).
  The entry is allocated at the grant with its two PMP fault bits. An ITCM block fills it with
  the raw word of grant + 1 (``u_itcm_due_q``, the grant registered, marks that cycle; the
  port's valid inputs do not reach the queue control); when the raw word's syndrome is
  non-zero, or the answer has no raw word, the entry is pending (``u_fq_pend_q``): the aligner
  does not read it, and in the next cycle (``u_fix_q``) the corrected word and the
  error/poison flags of grant + 2 rewrite it, one cycle later than without the error. When
  the queue is empty and the raw word's syndrome is zero, the aligner reads the raw word in the
  cycle it arrives (the IR loads then, one cycle before the entry could be read). An external
  block fills its entry at its response.
  A writeback or execute redirect reaches fetch one cycle later through its register (see
  Redirect rules); a restart (that register, or a prediction) resets the queue and sets the
  drop count of each port to its outstanding count (less a grant for the target); a request
  presented but not granted at a restart stays presented (``u_defer_q``) and is counted as
  dropped when granted, after which fetch continues at the target. The
  aligner reads the head (and next) entry and writes the instruction buffer (two
  instruction registers) when the buffer had a free entry at the start of the cycle; decode
  reads the buffer's head. In steady state one entry is held: the aligner writes and decode
  takes one per cycle.
* ID: an instruction that reads a register written by the instruction in execute takes the
  execute result when it is final there (ALU, link, AUIPC, finished multiply/divide) and
  otherwise waits; a register written by the instruction in writeback is taken from the
  writeback data in the cycle it is written, otherwise it waits. Loads and CSR reads thus
  cost no extra cycle once their writeback completes.
* Prediction (fetch): the aligner's predecode marks a JAL, and a conditional branch with a
  negative offset, as it writes it into the instruction buffer (``ir.predicted``); when the
  marked instruction is the buffer's head, fetch restarts at pc + imm from its own adder, once
  (``ib_ctl.pred``), whether or not decode takes it in that cycle; the fetch queue is restarted
  and the jump kept, a younger entry of the buffer dropped. A writeback or execute redirect of
  the same cycle overrides it in the next cycle (registered). Decode checks the mark against
  its decoder and passes it to execute.
* ID early load: for a load whose base register is not produced by the instruction in
  execute and is not a load or CSR result in writeback, a second adder computes rs1 + imm
  from the register file or the writeback result flop; when that address is an aligned
  address inside the configured TCMs, the LSU request register is made valid as the load moves
  to execute (``idex.early``), provided the register is free (its address and size are written
  in every cycle a load is in decode and the register is free), and execute and writeback hold no
  WFI, FENCE or FENCE.I (which could keep the load in execute beyond its response). The TCM answers
  while the load is in writeback, in its first or second cycle.
* EX: a branch or jump whose outcome differs from fetch's prediction mark (taken for JAL and
  backward branches, else not taken; JALR always) redirects fetch in its first cycle in
  execute, once (``u_redirected_q``), to the target or to pc + length; the instruction in
  decode is dropped in that cycle (fetch applies the redirect in the next, see Redirect
  rules). The load/store triggers are compared with the data
  address here; the match and its action go to writeback in ``exwb.trig_ls`` and
  ``exwb.trig_ls_halt``.
* WB: the first cycle performs every check; a posted store retires in it; an early load whose
  raw TCM word arrives in that cycle (the load was granted while in execute and execute did not
  hold it) completes with it: rd is written, the value bypassed to decode and the record
  captured from the raw word, and writeback takes the next instruction; else it waits for its
  corrected response (``u_state_q`` = response) unless that arrives in the first cycle; any
  other data access presents its request in the next cycle from flops (``u_state_q`` =
  request), waits for the response, and completes in the response cycle. The retire record of
  each completion or trap is captured at that edge (``idscp_cc_retire``) and shown on
  ``retire_o`` in the next cycle. CSR instructions read and
  write the CSR file in writeback, so no CSR hazard exists with older instructions; a CSR write
  refetches, so none exists with younger ones either. Traps, MRET, FENCE.I, debug entry and
  resume flush decode and execute.
* Replay: when the raw word of a load completed in cycle t had a non-zero syndrome (registered
  flag), cycle t + 1 is its replay: writeback does not start its instruction, execute does not
  advance or redirect or start a multiply/divide, decode does not issue; the operands of the
  instruction in execute that decode took from the raw word (``idex.raw_a``, ``idex.raw_b``)
  are replaced by the corrected word of t + 1; the load's record shown in t + 1 is withdrawn
  and shown again in t + 2 with the corrected value, and rd is written again. When the
  corrected response has ``error`` or ``poison``, the load takes its load access fault in
  t + 1 instead (from the registered record: ``mepc`` = its pc, ``mtval`` = its address), rd
  gets back its old value (read through the debug read port at t, ``u_old_q``), minstret its
  count, and the trap redirect flushes the younger instructions, none of which has completed
  (nothing derived from the raw word is stored or retires). A replay costs one cycle; a debug
  halt request or an interrupt waits for it. A load is not completed from its raw word while
  single-stepping.
* Multiply/divide: radix-16 multiply (the four partial products of four multiplier bits and
  the accumulator in three carry-save levels, then one 36-bit adder; 8 cycles), radix-2
  divide with a 33-bit adder (32 cycles), magnitudes for the signed high products and the
  divide, a final sign cycle only when a result is negated. The
  unit's ``busy_o`` (state flop not idle: started, not yet taken by writeback) goes to
  writeback, which holds a debug halt request while it is set; the multiply/divide then halts
  the core after it completes in writeback (``md_halt``, the same redirect as the end of a
  single step).

Timing
~~~~~~

Every request output, the retire record and every stage boundary is a flop (voted). Paths that
deserve attention at 400 MHz:

* Execute-to-decode bypass: ALU adder, result mux, bypass mux into the decode/execute
  register (one adder plus about 4 gate levels, plus the voter of the source flops).
* Writeback completion: data response valid -> ``wb_ready`` -> execute ready -> decode
  take -> the instruction buffer's count and read pointer (4 bits) and the decode/execute
  register enable; the aligner, the fetch queue and the decode pc do not depend on decode's
  take of the same cycle. ``wb_ready`` is the completion of the instruction in writeback
  without the first cycle's decision (halt request, interrupt, trigger, fault and illegal
  checks): where the two differ writeback redirects and kills execute, whose advance (not its
  ready) is gated by the flush; execute's ready and decode's take do not wait for the flush
  either (the flush clears the decode/execute valid and the buffer restarts one cycle later),
  and a WFI in its first cycle does not complete on the halt request alone (Debug). So neither
  the halt request input, nor the PMP compares, nor the trap decision reach the decode/execute
  register's enable, the early-load request or the instruction buffer's control: they end at
  the valid flops of decode/execute and execute/writeback, the execute/writeback register's
  enable, the multiply/divide kill, the LSU's cancel, the redirect register and the CSR file.
  The CSR legality check of the instruction in writeback has its own address input from the
  execute/writeback register (the debug port's check keeps the multiplexer selected by the
  halted flop). The response valid joins ``wb_ready`` in one term (a response ends the
  instruction, by completion or by an access fault); the response source (TCM or the port
  writeback waits on) and so the data and error multiplexers are selected by flops (the TCM
  response owner, the port register), not by the response valid. The debug halt request joins
  the first-cycle decision only (halt before, gated by two flop terms: writeback holds a
  multiply/divide, the multiply/divide unit is busy; the halt after a multiply/divide adds one
  flop term to the redirect of a completion, as the single step does) and the wake of a
  waiting WFI. No other input of the debug port reaches the chain: the abstract-access request
  is registered at the port (it shares the CSR address multiplexer and legality check with the
  instruction in writeback), and the load/store trigger match comes from the execute/writeback
  register.
* Writeback and execute redirect: first-cycle decision (halt request, PMP compare, trap
  decision) or branch compare -> redirect valid and target (trap vector adder) -> the redirect
  register in fetch (32 bits) and the flush of decode and execute (their valid flops, the
  multiply/divide kill, the LSU's cancel of an early load). Nothing else of fetch.
* Load data: raw TCM word (the RAM output of grant + 1 through the TCM's port multiplexer, not
  from a flop) -> word/byte select and extension -> register write data and decode bypass ->
  decode/execute register. The completion of a raw-word load comes from flops (the owner flop
  of grant + 1, the writeback state); the syndrome flag only loads a flop. In the core's unit
  synthesis the raw word is an input at 30 % of the period; in the complex the path starts at
  the RAM macro and crosses the TCM port multiplexer (not checked).
* Raw fetch word: RAM output -> queue entry data (one 2:1 multiplexer) and the syndrome flag
  -> pending bit; the fill enable comes from a flop (``u_itcm_due_q``). With the queue empty
  also RAM output -> aligner halfword multiplexer -> RVC expansion -> IR, and -> length
  (``is32``) -> IR load -> decode pc, queue pointers and counts; the syndrome flag gates the
  bypass, so it joins the IR load as well. Unit synthesis: inputs at 30 % of the period; in
  the complex the path starts at the RAM macro (syndrome tree included for the flag) and was
  not checked.
* Replay: corrected response flop -> word/byte select (address and size from the retire
  record register) -> register write data, retire record, and the operand replacement
  multiplexer in front of the decode/execute register (selected by flops).
* First writeback cycle: address flop -> PMP compares (no adder) and region decode -> trap
  decision -> trap vector adder (``mtvec`` + 4 x cause for vectored interrupts) -> fetch
  address register; and PMP address flop -> PMP compare -> trap decision -> completion chain
  (the unit's worst path after synthesis, below).
* Load/store trigger: ALU adder -> masked 32-bit compare with the trigger inputs -> lowest
  matching trigger -> execute/writeback register (in parallel with the execute-to-decode
  bypass, about as deep).
* Branch redirect: 32-bit comparator on execute operands -> redirect register.
* Early load address: instruction buffer flops (head select) -> register file read mux (read
  at the instruction's rs1 field, not at the decoder's output) -> writeback-result select
  (compared with the same field) -> 32-bit adder (rs1 + imm) -> request address register (its
  enable is "a load in decode and the register free", from the decoder, not the range check)
  and -> region and size compare -> request valid flop. The base never comes from the execute
  bypass.
* Prediction: instruction buffer flops (head select by the read pointer flop) -> mark and
  ``ib_ctl.pred`` -> queue counts, pointers and buffer control; head pc + J/B immediate (one
  32-bit adder) -> fetch address register and decode pc. Registered redirect: redirect
  register -> fetch address multiplexer -> region decode and PMP compares -> request valid
  (port outputs) and the queue entry's fault bits; the grant of that request -> allocation and
  counts, as for any request.
* Early-load grant: ``dtcm_req_ready_i`` -> ``early_free`` -> decode fire (joins the existing
  writeback completion chain).
* Register-bus post: ``rbs_req_ready_i``/``rbp_req_ready_i`` -> buffer grant -> buffer free
  -> post -> completion -> ``wb_ready`` (the same shape as the TCM store buffer's
  ``dtcm_req_ready_i`` path; the region decode of the first writeback cycle selects which
  buffer is asked). The buffer's request valid is a function of flops only (buffer valid and
  presented flags, both counters, the TCM idle flops); the response counters take the
  response valid into a 3-bit decrement, and ``bus_err_o`` comes from the pending-count flop.
* Completion into the CSR file: the completion of a posted full-word TCM store comes from the
  data TCM port's grant of the same cycle (``dtcm_req_ready_i`` -> store buffer free -> post
  -> completion); in the complex that grant leaves the TCM subsystem's bank arbiter about
  1,340 ps after the clock edge. The completion reaches the CSR file only as the retirement of
  minstret, which loads one pending bit (``u_csr.u_cnt_pend_q``). mcycle and minstret are each
  their register plus the pending bit of the last cycle (a 64-bit increment of flops selected
  by a flop); reads and the half that a write keeps take that value, so a read right after a
  retirement sees it. The mcountinhibit value being written loads the pending bits as well:
  no late term selects between a counter and its increment, a select that synthesis may build
  into the increment's carry chain. The CSR write and MRET's state change take the first-cycle
  term of their instruction (writeback's first cycle, no halt or trap before it), which is
  their completion: a CSR instruction and MRET have no data access or wait. The write's
  select of a written counter half or CSR comes last. The grant still reaches ``dpc`` and
  ``dcsr`` (the halt after a single step or after a multiply/divide, a final select) and the
  performance-monitor event tap (a flop).

Synthesis of the unit alone (``make synth SYNTH_TOP=idscp_cc_core``, server-main, ASAP7 slow corner
before placement, 2500 ps, inputs and outputs constrained at 30 % of the period, i.e. 750 ps of
input delay), this revision: 67,309 cells, 10,203 registers, no failing endpoint, worst slack 466.84
ps, from the halt request input ``dbg_req_i`` through the first-cycle decision and the writeback
redirect into the redirect register's target (``u_fetch.u_redir_pc_q``); register to register 624.26
ps, from a PMP address flop (``u_csr.gen_pmp[1].u_pmpaddr_q``) into the multiply/divide unit's
state. The same synthesis with the two TCM grant inputs (``dtcm_req_ready_i``, ``itcm_req_ready_i``)
at 1,340 ps of input delay, their arrival in the complex (a constraint made for the measurement
only, not in the repository): no failing endpoint, worst slack 456.17 ps, from ``dtcm_req_ready_i``
through the post of the store buffer, writeback's ready, execute and decode into the decode/execute
register; the worst CSR endpoint is ``u_csr.u_dpc_q`` at 516.70 ps (from the grant), mcycle and
minstret are above 900 ps (from ``dbg_req_i``, the write's select). The customer's margin of 250 ps
is met in both. The revision before (mcycle and minstret selected between their register and its
increment by the completion and by the mcountinhibit value being written, the CSR write enabled by
the completion): 67,544 cells, 10,197 registers, worst slack 269.01 ps (the same netlist timed with
the unmodified constraints), from ``dbg_req_i`` through the first-cycle decision, the CSR write, the
inhibit value of the performance monitors and the carry chain of the increment, into which synthesis
had built the inhibit's select, into ``u_csr.u_mcycle_q``; with the grants at 1,340 ps -79.47 ps,
426 endpoints under 250 ps (mcycle 183, minstret 192, ``g_hpm.u_hpm.g_cnt[1].u_cnt_q`` 51), all from
``dtcm_req_ready_i``. The complex's synthesis of that revision (``make synth``, ``idscp_top``,
server-main) gave 354 endpoints under 250 ps from writeback into ``u_csr``, worst -42.01 ps into
mcycle, from the port register of writeback's data access through the data TCM port's arbiter and
back. An earlier revision without the performance monitors: 55,880 cells, 8,244 registers, no
failing endpoint, worst slack 421.19 ps, from the halt request input ``dbg_req_i`` through the
first-cycle decision and the writeback redirect into the redirect register's target
(``u_fetch.u_redir_pc_q``, through the trap vector multiplexer), next 424.94 ps from the same input
through the flush into the multiply/divide unit's state (``u_ex.u_muldiv.u_state_q``, its kill);
register to register 550.39 ps, from a PMP address flop (``u_csr.gen_pmp[1].u_pmpaddr_q``) through
the PMP compare and the same decision into the same target register. The customer's margin of 250 ps
is met, inputs and outputs included. The design before the ITCM run-ahead limit (and before
writeback's ready moved into ``idscp_cc_wb_mem``, a change of no logic): 55,931 cells, worst
slack 459.33 ps (same start, into the multiply/divide state), register to register 570.39 ps.
A run with the registered
redirect and the predecode but the completion chain still carrying the decision gave 55,434
cells, 8,244 registers, worst slack 175.17 ps: from the instruction buffer's read pointer
through decode, the register file read and the early-load adder and range check into the
early-load address register (its enable), and from ``dbg_req_i`` through the decision, the
writeback ready, execute and decode into the early-load flags and (178.27 ps) into the
decode/execute register's enable; hence the restructuring of Timing (writeback ready without the
decision, take without the flush, the address register's own enable, the register file read at
the source fields). Earlier steps of the second design, one run each: with the raw TCM word, the
replay, the radix-16 multiply and the split stages (IR loaded when decode takes the previous
instruction): 53,933 cells, 7,830 registers, worst slack 20.05 ps, register to register, from
``u_wb.u_halted_q`` through the debug port's CSR address multiplexer, the CSR check, the trap
decision and the completion chain (execute advance, decode take) into the IR; with the raw-word
bypass into the aligner, the instruction buffer and the instruction's own CSR check: 55,643
cells, 8,142 registers, worst slack -440.14 ps (1,152 failing endpoints, from the halt request
input ``dbg_req_i`` through the first-cycle decision and the writeback redirect into the
instruction buffer entries; register to register -353.21 ps from a PMP address flop along the
same redirect), the buffer and queue entries then still written under the redirect of the same
cycle; with the entries written without it (the counts and the buffer control drop them): 55,130
cells, 8,145 registers, no failing endpoint, worst slack 42.03 ps (from ``dbg_req_i`` into a
fetch queue fault entry, through the allocation's redirect term), register to register 124.89 ps
(PMP address flop, trap decision, redirect, allocation, fault entry). With the fault entries
written without it as well (this revision): 55,297 cells, 8,145 registers, no failing endpoint,
worst slack 122.73 ps, from the halt request input ``dbg_req_i`` (750 ps input delay) through
the first-cycle decision and the writeback redirect into the fetch queue's allocation count
(``u_fetch.u_queue.u_n_alloc_q``); register to register 203.27 ps, from a PMP address flop
(``u_csr.gen_pmp[1].u_pmpaddr_q``) through the PMP compare, the trap decision, the redirect and
the allocation into the same count. Both miss the customer's margin of 250 ps (the revision
before the second design had 271.62 ps). The revision before the second design: 49,585 cells,
7,704 registers, no failing endpoint; worst slack 271.62 ps, register to register, from a PMP
address flop (``u_csr.gen_pmp[1].u_pmpaddr_q``) through the PMP compare of the first writeback
cycle, the trap decision and the completion chain into the fetch stage's decode-pc register; the
worst path from an input among the report's worst 20 is 282.52 ps, from ``rbp_rsp_valid_i``
along the completion chain into the instruction register. On the revision before
(abstract-access request, trigger inputs and response valid as described above not yet separated
from the chain; 48,787 cells): worst slack -135.77 ps (420 failing endpoints) from the
abstract-access address ``dbg_req_i.acc_addr`` through the CSR address multiplexer, the CSR
legality check and the completion chain into the decode-pc and instruction registers, a path
that was structural only (an access is served while writeback holds no instruction) but timed;
worst register-to-register slack 313.22 ps (from ``u_wb.u_halted_q`` along the same chain). A
run with only the request register and the trigger compare in execute gave 150.29 ps from
``dtcm_rsp_valid_i`` (no change of the logic on that path), hence the response-valid
restructuring: the chain's figures vary from one synthesis run to the next without a change of
its logic, so the margin of one run is not a bound.

Verification status
-------------------

Run by the designer on an earlier version of the core (without the store buffer, the early
load, the decode prediction and the empty-writeback halt) with a scratch testbench that is not
part of the repository, and not repeated since: lint (Verilator ``-Wall`` in both
configurations, slang), Verible format check, Yosys elaboration check
(``proc; check -assert``) all clean; the following programs pass, also with random request
back-pressure, external latency up to 12 cycles, random initial state and periodic
single-copy upsets (each counted exactly once by
``mvoterr`` with no change of results):

* C program (gcc ``-march=rv32emc_zicsr -mabi=ilp32e -O2``): 160 operand pairs through all
  eight M operations against values from an independent model (including division by zero
  and overflow), CRC32, recursion, sorting, byte/halfword sign extension, shifts, external
  memory, shared and private register segments, counters.
* Assembly trap test: illegal (all-zero, RV32E x16, ``dcsr`` access, write to ``mhartid``),
  ECALL, EBREAK, misaligned load, access faults (hole, AXI subordinate region, response
  error), mtvec/mepc WARL, software/timer/local interrupts and their priority, WFI wake with
  MIE clear, vectored mode, U mode with PMP (NAPOT and TOR, denied load, counter enable),
  ECALL from U, PMP lock of an entry and of its TOR predecessor address, FENCE.I on code
  written through the data port, compressed arithmetic.
* ALU loop from ITCM: CPI 1.03 (including the loop branch); the same loop fetched from
  external memory.
* Debug: abstract access refused while running, halt request, dcsr/dpc read, GPR/CSR write
  and read-back, x16 and nonexistent CSR errors, five single steps, resume.

Unit testbench of record (``dv/unit/cc_directed``, ``cc_random``, ``cc_upset``: every retire
record compared with the reference model, final memory images compared), both configurations,
Verilator with random initial state, seed 1, ``make test TESTS="cc cc_directed cc_random
cc_upset"``:

* ``cc_directed``: 85 of 85 programs pass in both configurations: 31 programs once with ideal
  responders and once with back-pressure and random latency (among them ``jal_first_boot0``,
  ``jal_first_boot6``, ``jal_first_ext``, ``jal_first_late_fe`` and ``jal_first_late_fe_ext``:
  a JAL as the first instruction at the boot address, over a NOP and data words (at boot
  address 0 the word ``0x0180006f``, ``j 0x18``; at block offset 6 across two fetch blocks; in
  external memory; with fetch enable raised 9 or 3 cycles after reset release, no fetch or
  retirement before it), then JALs and backward branches as the first instruction at the
  target of a decode prediction, of an execute correction (taken forward branch, not-taken
  backward branch, JALR) and of a writeback redirect (CSR write, FENCE.I, MRET), and a JAL as
  the first instruction at a trap vector (direct mode, and the timer entry in vectored mode);
  the data words between each jump and its target would redirect or trap if executed;
  ``posted``: loads
  right behind posted stores to the same and other words and through the ITCM, a sub-word
  store behind a posted one, back-to-back posted stores, register-bus and external accesses
  behind posted stores, a store right before an interrupt, a store of code followed by
  FENCE.I; ``mem_errors``, whose TCM store errors are sub-word stores and whose register
  segment store errors are posted; ``rb_post``: posted register-bus stores with a responder
  that accepts back to back and answers in order, latency 4 (as the fabric) and, in the
  second run, 1 to 6 cycles with 50 % ready: eight stores to one port then a load of the same
  port, the other port behind posted stores, sub-word register stores, TCM and external
  accesses and ``FENCE`` between them, a store loop, a store right before an interrupt, and
  three error responses to posted stores on both ports; ``ldst_private_reg_pipelined``), the
  17 cycle measurement programs of Performance, and 6 runs of TCM programs under repeated
  debug halts (see Debug): 960 halts in each configuration, 197 within one cycle, 761 right
  after a multiply/divide, worst 35 cycles; ``muldiv_halt20`` (a halt 20 cycles after every
  resume) fails on the earlier core, whose halt abandoned a multiply/divide in flight (no
  retirement for 5,000 cycles at the first multiply). Up to 4 (ideal) and 6 (random) posted stores were outstanding on one
  port. For every program the test checks that the number of ``bus_err_o`` cycles equals the
  number of store error responses the register-bus responders gave, and that this number is
  the one the program planned (2 in ``mem_errors``, 3 in ``rb_post``, else 0). The reference
  model has no posted-store errors: those error ranges are given to the responders only, and
  the erroring stores write zero so that the model's write leaves the same image.
* ``cc_upset``: 2 of 2 programs pass in both configurations (every injected upset counted
  once; the table of upset targets includes the store buffer, the early-load registers, the
  register-bus store buffer, both posted-store counters, the pending bus-error count and the
  debug access request register).
* ``cc_random``: 12 of 12 programs pass in both configurations.
* ``make lint.idscp_cc_core``, ``make elab.idscp_cc_core`` and ``make elab-tmr.idscp_cc_core``
  pass (triplication measured: 7704 flops, 2568 triplicated bits, no other flop, in both
  configurations; the register-bus store buffer, counters and pending count add 81 bits, the
  debug access request register 47 and the load/store trigger match in the execute/writeback
  register 2).
* ``make test TESTS="top_ctq top_boot top_rand_cc top_errors"`` (the control core in the
  complex with the real TCM subsystem, register fabric, CTQ and interrupt controller) passes:
  ``top_ctq`` (server-main, broadcast figure in Performance), ``top_boot`` (server-main),
  ``top_rand_cc`` and ``top_errors`` in both configurations.
* On this revision (abstract-access request registered at the port, load/store triggers
  matched in execute, response valid last in the completion chain) ``make test TESTS="cc
  cc_directed cc_random cc_upset mut_cc top_dbg top_dbg_muldiv top_boot top_rand_cc"`` passes,
  14 of 14 (every test in both configurations where it has them; ``top_boot`` server-main,
  ``mut_cc`` bringup-min); ``top_ctq`` and ``top_errors`` were not rerun. The new
  ``cc_directed`` check of the abstract-access latency fails on the revision before (1,920
  errors in server-main, the first ``acc_done`` one cycle after ``acc_valid``).
* Raw TCM word, replay, radix-16 multiply and the split of writeback and fetch (this revision):
  ``make test TESTS="cc_directed cc_random cc_upset cc_replay mut_cc"`` passes, 9 of 9 (both
  configurations, ``mut_cc`` bringup-min; ``cc_upset``: 273 and 776 upsets, each counted once;
  the upset table includes the new registers). ``cc_replay`` (24 programs per configuration):
  every load replay program, the poisoned load and the fetch programs with all ITCM blocks
  flipped match the model; the 16 replayed load + use pairs take 64 cycles against 48 without
  the flips (one cycle per replay); the 64-instruction ALU block takes 64 cycles with and
  without its 84 flipped fetch words (the queue hides the one-cycle hold). The replay test fails
  on a copy of the core whose syndrome flags are tied to zero (raw words used without replay,
  server-main): 22 of 24 programs fail (all but the two runs without flips), 123 errors. ``make lint.idscp_cc_core``, ``lint.idscp_top``,
  ``lint.idscp_tcm_top``, ``lint-format``, ``lint-structure`` and
  ``make elab-tmr.idscp_cc_core`` pass: 8142 flops, 2714 triplicated bits, no other flop
  (both configurations), 146 bits
  more than before: the ITCM grant flag, the fix flag and four pending bits of the fetch queue,
  the raw-load completion and syndrome flags, the 32-bit old rd value, two raw-operand flags of
  the decode/execute register (42), the second instruction register and the buffer's control
  (104).
* The TCM responder of the testbench reports a test error if it would answer a full-word store
  with an error (the real TCM cannot, and the core relies on it); the assertion
  ``PostedStoreNoError`` of ``idscp_cc_lsu`` checks the same in every simulation.

* Registered redirect, predecode at the instruction buffer, completion chain without the
  first-cycle decision, interrupt kept off a multiply/divide (this revision, seed 1, both
  configurations, ``mut_cc`` bringup-min): ``make test TESTS="cc_directed cc_random cc_upset
  cc_redirect cc_replay mut_cc"`` passes, 11 of 11; ``cc_directed`` 95 of 95 programs per
  configuration with the cycle figures of Performance (two replay figures added),
  ``cc_redirect`` 25 of 25 (the third pass added), ``cc_replay`` 24 of 24 (16 load + use pairs
  64 cycles against 48 without flips; the ALU block 64 cycles with and without its 84 flipped
  fetch words), ``cc_upset`` 265 and 676 upsets, each counted once (the upset table includes
  the redirect register and the request-wait flag). ``cc_redirect`` failed before this
  revision's fault-bit fix (``redirect_fetch``: the instruction behind a PMP write that denies
  its upper granule executed instead of faulting; seen on the first step of this revision; the
  swap dates from the split of the fetch stage, after which ``cc_redirect`` had not been run). Cover bins of ``cc_redirect`` (both configurations summed,
  ``coverage.dat`` of each run): all 31 reached, each redirect source (JAL, backward branch,
  forward branch, JALR, trap, interrupt, MRET, FENCE.I, CSR write, load replay) with the queue
  empty, half full and full, and the debug resume with the queue empty (6 to 1,056 hits per
  bin; a resume with the queue half full or full cannot occur, asserted by
  ``ResumeQueueEmpty``, which held). ``make test TESTS="top_ctq top_emu
  top_fp_wait top_ctq_full top_rand_cc top_dbg top_dbg_muldiv top_boot top_cc_ecc
  top_seu_ctrl"`` passes, 16 of 16 (every configuration each runs in); ``top_ctq`` figure in
  Performance. ``make lint.idscp_cc_core``,
  ``lint-format``, ``lint-structure``, ``make elab.idscp_cc_core`` and ``make
  elab-tmr.idscp_cc_core`` pass: 8244 flops, 2748 triplicated bits, no other flop (both
  configurations), 33 bits more than the last revision before (8,145 registers in its unit
  synthesis): the redirect register (32) and the request-wait flag (1).

* mcycle and minstret with the count of the last cycle in a pending bit, CSR write and MRET from the
  first-cycle term (this revision, seed 1): ``make test TESTS="cc cc_directed cc_random cc_redirect
  cc_replay cc_replay_poison cc_replay_random cc_replay_redirect cc_upset mut_cc top_hpm_cc
  top_cov_cc top_cc_ecc top_cc_fence top_ctq top_boot top_seu_ctrl top_dbg top_emu"`` passes, 27 of
  27 (every configuration each runs in); the cycle figures of Performance and the ``top_ctq``
  figures (192 cycles, 174 to 192, server-main; 353 cycles bring-up) as before; ``cc_replay_random``
  gives the same output as on the revision before (worst cost of one replay 3 cycles over 182
  windows, 2,046 raw errors granted). The upset table includes ``u_csr.u_cnt_pend_q``.
  ``cc_directed`` fails on a copy of the core whose minstret read takes the register without its
  pending bit: 3 errors in each configuration, the ``csr`` program's minstret reads one lower than
  the model's. ``make lint`` and ``make elab`` pass (triplication: 10167 flops, 3389 triplicated
  bits, no other flop, both configurations).

Not exercised by the unit testbench of record: resume with single step, abstract GPR/CSR
writes, the triggers, halt requests with register-bus or external accesses in flight or with
back-pressure; not run at all: step over a trapping instruction, halt during WFI, a posted
store to a TCM word that holds an uncorrectable error in the real TCM (the unit testbench has
no SECDED model), the other top-level tests, and an error response to a posted register-bus
store in the complex (``bus_err_o`` through INTC BUSERR bit 0 to mip bit 18 is checked by
lint and by the INTC unit test only; no top-level test makes the fabric answer a control-core
store with an error). The reference model has no posted-store error rule, so the unit test
keeps such errors out of the model (responder-only error ranges).

Known limitations
-----------------

* A debug halt request waits for a data access in flight in writeback (a core stalled on a
  register-bus or external response that never returns cannot be halted). A fetch that never
  returns no longer blocks a halt.
* Fetch requests are not gated by PMP: a denied block is read and discarded, and the
  instruction faults when it reaches writeback. Early TCM loads are not gated by PMP either:
  a denied read is performed and its data discarded (the register, the retire record and the
  bypass never see it; the load takes its access fault in writeback). Gating it would put the
  PMP compares (four entries, TOR/NAPOT) after the early-load adder in decode, or between the
  request register and the request valid, whose grant joins the decode take through the
  register's free flag; neither was built or timed in this revision.
* Sub-word TCM stores, register-bus loads and external accesses still occupy writeback for at
  least three cycles (check, request, response), TCM sub-word stores four.
* An error response to a register-bus store is imprecise (``bus_err_o`` and INTC BUSERR bit
  0): the faulting store's pc and address are not recorded anywhere; software that needs
  them issues a ``FENCE`` after the store and reads BUSERR, or uses loads.
* A TCM store right after register-bus stores waits until they are all answered (about 4
  cycles after the last grant with the fabric), and a register-bus access after a TCM store
  waits for the TCM response, so alternating TCM and register stores gain little.
* A TCM load may be performed before an earlier register-bus store (no ``FENCE`` implied).
* A load right after the instruction producing its base register is not requested early.
* Taken-jump penalty: 2 cycles from fetch's prediction at the instruction buffer's head (JAL,
  backward branches), 3 from execute (JALR, forward taken branches, mispredicted backward
  branches); no branch target buffer. The prediction is made at the buffer's head, not as the
  block enters the fetch queue, so a jump costs its 2 cycles even when the queue ran ahead.
* A load completed with its raw word writes rd before its syndrome is known; for an
  uncorrectable word the replay writes the old value back one cycle later. No instruction reads
  the register in between (decode and execute hold in the replay cycle), but a register-file
  upset test sees two writes.
* A replay holds a debug halt request and an interrupt by one cycle; the halt latency with a
  TCM load in its replay is one cycle more than the figures of Debug.
* An interrupt is not taken on a multiply/divide in writeback: the interrupt latency is one
  instruction longer when it becomes pending while one is there.
* The unit's timing is measured in the core's own synthesis (inputs at 30 % of the period, and
  once with the TCM grants at their arrival in the complex, see Timing); the complex's
  synthesis was not rerun on this revision.
