Compute pipeline
================

The compute pipeline (``idscp_cp_top``, folder ``rtl/cmp_pipeline``) implements stages D, X, M and
W of the six-stage fine-grained multithreaded compute core. The front end (F1, F2) delivers the
head instruction of every hart; the pipeline selects one hart per cycle, decodes, executes and
commits its instruction. It implements RV32IMAC, Zicsr and Zifencei in machine mode only, and
with ``zb_ext`` (server-main) the bit-manipulation extensions Zba, Zbb, Zbc and Zbs (section Bit
manipulation), for N = ``num_cmp_harts`` harts (hart ids 1..N; every per-hart array is indexed by
h = hart id - 1).

.. contents::
   :local:

Interface
---------

All signals are synchronous to ``clk_i``; ``rst_ni`` is the active-low asynchronous reset. The
module takes one parameter ``Cfg`` of type ``idscp_cfg_pkg::cfg_t`` (default ``CfgServerMain``).

==================================  ======  ========================================================
Port                                Dir     Meaning
==================================  ======  ========================================================
``insn_valid_i[N-1:0]``             in      hart h's fetch-buffer head ``insn_i[h]`` is valid
``insn_i[N-1:0]`` (fe_insn_t)       in      head instruction of each hart, with its predecoded
                                            issue and hazard fields (``pd``)
``insn_pop_o[N-1:0]``               out     one-hot0: the head of that hart was issued this cycle
``fetch_en_o[N-1:0]``               out     may fetch (running, not sleeping, halted, quiescing)
``redirect_x_o`` (fe_redirect_t)    out     mispredict or replay redirect, from a flop (see below)
``redirect_w_o`` (fe_redirect_t)    out     trap, mret, park, WFI, FENCE.I, start/restart/resume
``update_o`` (fe_update_t)          out     predictor update, from a flop, one per resolved CF insn
``fe_idle_i[N-1:0]``                in      the front end has no fetch outstanding for the hart
``lsu_req_valid_o/ready_i``         out/in  request in X; accepted when both are high
``lsu_req_o`` (lsu_req_t)           out     request payload
``lsu_req_slot_o``                  out     nothing issued behind this request (TCM response slot)
``lsu_rsp_valid_i/lsu_rsp_i``       in      response in W, two cycles after acceptance
``lsu_rsp_next_i``                  in      with a response: the load's data follows next cycle
``lsu_commit_valid_o/commit_o``     out     answer to every response in the same cycle
``lsu_cpl_valid_i/ready_o/cpl_i``   in/out  completion of a parked request
``lsu_flush_o[N-1:0]``              out     hart h's younger instructions are flushed this cycle
``lsu_idle_i[N-1:0]``               in      the LSU holds nothing (queued, parked, store) of hart h
``rc_ctrl_i[N-1:0]``                in      run control per hart (run, quiesce_req, restart, pc)
``rc_status_o[N-1:0]``              out     status per hart
``irq_i[N-1:0]`` (hart_irq_t)       in      interrupt lines per hart (meip, mtip, msip, local[15:0])
``mtime_i[63:0]``                   in      machine timer, read through ``time``/``timeh``
``dbg_req_i/dbg_rsp_o[N-1:0]``      in/out  debug access per hart
``dbg_trig_i[T-1:0][N-1:0]``        in      trigger t of hart h is ``dbg_trig_i[t][h]``, T = 4
``retire_o`` (retire_t)             out     one record per cycle: retired instruction or taken trap
``err_o`` (err_event_t)             out     register-file parity error event
``rf_inj_i[N-1:0]`` (inj_ctrl_t)    in      error injection into hart h's register file (next write)
``rf_inj_done_o[N-1:0]``            out     the injected write of hart h is done (the cycle after it)
``resv_clear_o[N-1:0]``             out     one-cycle pulse: a trap of hart h clears its reservation
``reg_req_*``, ``reg_rsp_*``        in/out  compute-core register block (``Cfg.recovery`` or
                                            ``Cfg.zihpm``)
``wdt_timeout_i[N-1:0]``            in      watchdog stage-1 time-out level of hart h (recovery)
``rcv_kill_o[N-1:0]``               out     rollback kill of hart h (the LSU's restart input)
``rcv_hold_o``, ``rcv_busy_o``      out     per hart: stores held; held or uncommitted work
``rcv_st_valid_i``, ``rcv_st_i``    in      committed store of a hart whose stores are held
``rcv_rel_*``                       out/in  released store into the store buffer (valid/ready)
``rcv_ld_i``, ``rcv_ld_overlap_o``  in/out  M-stage load lookup of the held stores
``rcv_inj_i[N-1:0][2:0]``           in      error injection into hart h's recovery log ([h][0]),
                                            checkpoint file ([h][1]) and checkpoint CSR words
                                            ([h][2]) (recovery unit chapter)
``rcv_inj_done_o[N-1:0][2:0]``      out     that array's injected write is done (its cycle)
==================================  ======  ========================================================

Outputs ``redirect_x_o``, ``redirect_w_o``, ``update_o``, ``retire_o``, ``err_o`` and
``resv_clear_o`` are driven from flops (``retire_o.mem_wdata`` of an AMO through the AMO
function after its flops): they are valid in the cycle after the event at X or W.
``rf_inj_done_o`` is driven from a flop too, one cycle after the register write that took the
flip, and ends in the EMU's injection register. ``rcv_inj_done_o`` is the AND of the control's
armed bit with the recovery unit's RAM write enable or copy write condition, from the unit's
flops (recovery unit chapter, Error injection), as the TCM's and the I-cache's done pulses. The front end must drop the
redirected hart's fetched instructions at the edge that ends the cycle in which it sees the
redirect. When both redirects name the same hart in the same cycle, ``redirect_w_o`` wins (the
pipeline already suppresses a redirect from X when W flushes the same hart in the same cycle, so
this does not happen; the front end may still give W priority). ``insn_pop_o``,
``lsu_req_valid_o``, ``lsu_commit_valid_o``, ``lsu_cpl_ready_o`` and ``lsu_flush_o`` are
combinational.

Issue and hazards (stage D)
---------------------------

* Every cycle at most one hart issues. Candidates are harts whose head is valid, that are started
  and running (run = 1), not sleeping, parked, halted, quiescing, restarting, stopped by an error,
  waiting on a divide, or in the cycle in which a registered redirect of that hart is presented,
  and whose head has no hazard. Among candidates a round-robin arbiter picks one; a hart that
  cannot issue is skipped without a bubble. A hart alone with no hazard issues every cycle.
* A completion (a parked request's ``lsu_cpl`` or the divider's result) is injected at D in place
  of an issue; in that cycle no hart issues. The divider's completion has priority over
  ``lsu_cpl``; ``lsu_cpl_ready_o`` is high when no divider completion is injected and no
  response slot is reserved.
* TCM response slot: a load in X whose base register (after forwarding, from the stage registers)
  lies in the TCM window (below 2 MB) is predicted to read a TCM. In its X cycle D issues and
  injects nothing, and the request carries ``lsu_req_slot_o``: with nothing behind it, W can hold
  the load one more cycle for its TCM data (see the W stage). A wrong prediction costs that issue
  cycle; a TCM load not predicted parks as before.
* Hazards of the head of hart h (only between instructions of the same hart):

  - a source register (rs1/rs2 used, not x0) equals the destination of a load, LR, SC or AMO of
    hart h in X or M, of a load of hart h held in W for its TCM data, or of a multiply (MUL,
    MULH, MULHSU, MULHU, CLMUL, CLMULH, CLMULR) of hart h in X;
  - with ``Cfg.rtm``, when hart h is the trailing hart of a pair in redundant mode: a source
    register equals the destination of a CSR instruction of hart h in X or M on a CSR that the
    trailing hart reads from the load value queue (``mhartid``, ``mip``, the counters; recovery
    unit chapter, Redundant-thread mode): its value is the queue's, taken in W, and D reads it
    there through the write-through path as a load's; its result in X and M is the hart's own
    CSR value, which forwarding would pass on;
  - a CSR instruction (CSRRW/S/C and immediate forms) issues only when hart h has no instruction
    in X, M or W (CSR instructions are serializing; they read the CSRs in X with every older
    instruction committed);
  - a memory instruction (load, store, AMO, LR, SC, FENCE, FENCE.I) issues only while
    ``lsu_req_ready_i`` is high in D;
  - a divide or remainder issues only when the divider is free and no divide is in X.

  The hazard check and the select take the head's predecoded fields ``insn_i[h].pd`` (source
  registers and their use bits, memory, CSR and divide classes; compute-core front end chapter,
  section Predecode for issue select), which equal this pipeline decoder's fields of the head
  (asserted, ``PdIsDecode``): the hazards are the decoder's exactly. Each head's RVC expansion
  and decode run in parallel with the select, for the D/X register and the register-file read
  addresses.

* Result distances, in issue slots of one hart (1 = back-to-back): ALU, shift, compare, LUI,
  AUIPC, JAL/JALR link, CSR read, completions and the X-stage bit-manipulation instructions: 1;
  multiply and carry-less multiply: 2; load/LR/SC/AMO data and a trailing hart's read of a CSR
  from the load value queue: 3 (the load
  is in W when the dependent instruction is in D; the value is written through to the register
  read). After a divide the hart issues nothing until the quotient or remainder is injected.
  Forwarding: X takes operands from M and W results; D takes the value being written in W.

Execute (stage X)
-----------------

* ALU, shifts, compares, branch compare and target, JAL/JALR, AGU (rs1 + imm), misaligned check,
  multiplier stage 1 (four 17x17 signed partial products, or four 16x16 carry-less products),
  the bit-manipulation unit (with ``zb_ext``), CSR read, divider start.
* Branch resolution: every branch, JAL and JALR that is not killed produces ``update_o`` in the
  next cycle with the kind (CF_BRANCH, CF_JAL, CF_JALR, CF_CALL when rd is x1/x5, CF_RET when JALR
  has rs1 x1/x5 and rd x0), taken, target, ``mispredict`` and the instruction's ``ghr`` and
  ``ras_ptr``. mispredict = (taken != pred_taken) or (taken and target != pred_target). A
  non-control-flow instruction with pred_taken = 1 is a mispredict too: ``update_o`` with kind
  CF_NONE, taken 0. A mispredict produces ``redirect_x_o`` of that hart only (to the target or pc
  + length) in the next cycle.
* Memory instructions: the address is rs1 + imm (AMO, LR, SC: rs1). A misaligned access (halfword
  at an odd address, word not 4-byte aligned; AMO/LR/SC not 4-byte aligned) is detected in X and
  is not sent: it traps at W with cause 4 (load, LR) or 6 (store, SC, AMO) and mtval = address.
  Nor is an instruction with a fetch error, a register parity error or an execute trigger hit
  sent. Otherwise ``lsu_req_valid_o`` is raised. If ``lsu_req_ready_i`` is low in that cycle, the
  instruction is killed and replayed: ``redirect_x_o`` names its own PC in the next cycle and the
  hart's younger instructions are dropped.
* A load or store trigger hit (a compare of the AGU sum) does not hold the request back: the
  request is sent, and the instruction takes its breakpoint exception or debug halt at W, which
  answers its LSU response with ``lsu_commit`` = 0. The access therefore has no architectural
  effect (a store never enters the store buffer; uncached, register-bus, fast-page and atomic
  accesses issue only after commit); a cacheable load may start a line fill and a TCM load reads
  the TCM, as a discarded load of a flushed hart does. So ``lsu_req_valid_o`` depends on the
  low two bits of the AGU sum only, not on its carry chain.

Cache-block management (Zicbom)
-------------------------------

With ``Cfg.wb_dcache`` set the compute harts implement the Zicbom extension of the RISC-V Base
Cache Management Operation ISA Extensions, version 1.0: ``cbo.inval``, ``cbo.clean`` and
``cbo.flush``, in major opcode MISC-MEM (``0001111``) with funct3 ``010``, rd = x0 and
``imm[11:0]`` 0, 1 and 2 respectively; the operand is rs1 (no offset), the cache block the D-cache's
32-byte line. The decoder gives a memory instruction (``is_mem``) with ``lsu_op``
``LSU_CBO_INVAL``, ``LSU_CBO_CLEAN`` or ``LSU_CBO_FLUSH``, rs1 read, no register written; the AGU
address is rs1 with its low five bits kept (the LSU uses the line, and never traps the request as
misaligned). The request follows the rules of the other parked LSU operations (it issues only
while it is the oldest of its hart, answers PARKED or FAULT, and completes through ``lsu_cpl``);
its behaviour is in the D-cache chapter (section Write-back segments). A fault is a store/AMO
access fault (cause 7, mtval = rs1). Its retire record reports no memory access (``mem_valid`` =
0, section Retire record). Any other encoding with funct3 ``010`` (another immediate, or
rd other than x0) is an illegal instruction, and with ``wb_dcache`` clear (bringup-min) all of them
are. The Zicboz and Zicbop instructions are not implemented (``cbo.zero`` is illegal; the
prefetch hints are encodings of ``ori`` with rd = x0 and execute as that).

Bit manipulation
----------------

With ``Cfg.zb_ext`` set (server-main) the compute harts implement the Zba, Zbb, Zbc and Zbs
extensions of the RISC-V Bit-Manipulation ISA-extensions, version 1.0.0, in their RV32 form.
With ``zb_ext`` clear (bringup-min) none of this logic exists: every encoding of the table below
is an illegal instruction (cause 2, mtval = the instruction bits), exactly as in a pipeline
without the extensions, and the pipeline's netlist is the one without them.

Instructions
~~~~~~~~~~~~

R-type instructions are in major opcode OP (``0110011``), the immediate and unary ones in
OP-IMM (``0010011``). For the immediate forms, ``imm[11:5]`` takes the place of funct7 and
``imm[4:0]`` (the shift amount or bit index ``shamt``) that of rs2; the unary instructions fix
``imm[4:0]`` too. Unit X: computed in the X stage in one cycle; unit MUL: the two-stage
multiplier.

=============  ========  ==================  ======  ==============  ====  =========
Instruction    Opcode    funct7 / imm[11:5]  funct3  rs2 / imm[4:0]  Unit  Extension
=============  ========  ==================  ======  ==============  ====  =========
sh1add         OP        0010000             010     rs2             X     Zba
sh2add         OP        0010000             100     rs2             X     Zba
sh3add         OP        0010000             110     rs2             X     Zba
andn           OP        0100000             111     rs2             X     Zbb
orn            OP        0100000             110     rs2             X     Zbb
xnor           OP        0100000             100     rs2             X     Zbb
min            OP        0000101             100     rs2             X     Zbb
minu           OP        0000101             101     rs2             X     Zbb
max            OP        0000101             110     rs2             X     Zbb
maxu           OP        0000101             111     rs2             X     Zbb
rol            OP        0110000             001     rs2             X     Zbb
ror            OP        0110000             101     rs2             X     Zbb
zext.h         OP        0000100             100     00000           X     Zbb
clz            OP-IMM    0110000             001     00000           X     Zbb
ctz            OP-IMM    0110000             001     00001           X     Zbb
cpop           OP-IMM    0110000             001     00010           X     Zbb
sext.b         OP-IMM    0110000             001     00100           X     Zbb
sext.h         OP-IMM    0110000             001     00101           X     Zbb
rori           OP-IMM    0110000             101     shamt           X     Zbb
orc.b          OP-IMM    0010100             101     00111           X     Zbb
rev8           OP-IMM    0110100             101     11000           X     Zbb
clmul          OP        0000101             001     rs2             MUL   Zbc
clmulr         OP        0000101             010     rs2             MUL   Zbc
clmulh         OP        0000101             011     rs2             MUL   Zbc
bclr           OP        0100100             001     rs2             X     Zbs
bext           OP        0100100             101     rs2             X     Zbs
binv           OP        0110100             001     rs2             X     Zbs
bset           OP        0010100             001     rs2             X     Zbs
bclri          OP-IMM    0100100             001     shamt           X     Zbs
bexti          OP-IMM    0100100             101     shamt           X     Zbs
binvi          OP-IMM    0110100             001     shamt           X     Zbs
bseti          OP-IMM    0010100             001     shamt           X     Zbs
=============  ========  ==================  ======  ==============  ====  =========

Every other encoding stays illegal with the extensions enabled, in particular: the RV64-only
forms (``add.uw``, ``sh1add.uw`` to ``sh3add.uw``, ``slli.uw`` and the word forms, all in OP-32
and OP-IMM-32, and ``rev8`` with ``imm[11:0]`` = ``0x6B8``); ``rori``, ``bclri``, ``bexti``, ``binvi`` and
``bseti`` with ``imm[5]`` (instruction bit 25) set; funct7 ``0000100`` funct3 100 with rs2 other
than x0 (``pack`` of Zbkb); and the other instructions of Zbkb, Zbkc and Zbkx (``brev8``,
``zip``, ``unzip``, ``xperm4``, ``xperm8``), which are not implemented. The results are those of
the extension's definitions: shNadd = rs2 + (rs1 << N); clz, ctz of zero give 32; the shift
amount of rol and ror and the bit index of bclr, bext, binv and bset are rs2[4:0]; clmul is bits
[31:0] of the 63-bit carry-less product of rs1 and rs2, clmulh bits [63:32] (bit 63 is 0) and
clmulr bits [62:31].

Stages, latency and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Every instruction of unit X takes one cycle in X, like an ALU instruction: its result is in
  the X/M register, it is forwarded from M and from W to a dependent instruction in X, and a
  dependent instruction issues in the next slot of the hart (result distance 1, back-to-back).
* clmul, clmulh and clmulr are multiplies to the rest of the pipeline: stage 1 in X, stage 2 in
  M, the result enters the M/W register. A source register of a head that equals the destination
  of a carry-less multiply of the same hart in X is a hazard, exactly as for MUL; the result is
  forwarded from W to X (result distance 2: one empty slot of the hart, which other harts fill).
* None of the instructions accesses memory, reads or writes a CSR or can trap (with the
  extensions enabled): their only exceptions are those of any instruction (instruction access
  fault, register-file parity stop, execute trigger, interrupt at W).

Datapaths and timing at 2.5 ns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* sh1add, sh2add, sh3add use the ALU adder: operand A is rs1 shifted left by 1, 2 or 3, then
  the same single 32-bit add as ADD; no second adder is chained. The shift select (from the D/X
  register) is applied to each forwarding source (the D/X operand, the M and W results, all
  flops) ahead of the forwarding select, so that the late forwarding select meets the shifted
  values in its own 3:1 mux before the operand-A select. In Yosys's generic mapping (no timing
  constraints) the X stage's longest path, the AGU sum into the load and store trigger compare
  and the trap value, still grows from 85 to 87 gate levels with the shift (85 with the
  bit-manipulation unit alone); a timing run of this revision has not been made.
* The bit-manipulation unit ``idscp_cp_bitmanip`` computes the other X instructions from the
  forwarded rs1 and operand B (rs2 or the immediate) beside the ALU: min, max, minu, maxu (the
  X stage's branch comparator, rs1 < rs2 signed and unsigned after forwarding, and a 2:1 select
  of rs1 or rs2); andn, orn, xnor (one gate);
  clz and ctz (ctz first reverses the bit order; then a five-level leading-zero tree of 2:1
  selects); cpop (a tree of small adders: 1-, 2-, 3-, 4- and 5-bit sums, 6-bit result); rol,
  ror, rori (a five-level rotator by operand B[4:0]); orc.b, rev8, sext.b, sext.h, zext.h
  (wiring and one gate); bclr, bset, binv (a 5-to-32 decode of operand B[4:0], then one gate);
  bext (a 32:1 select). Its result is one more input of the X result select. The longest of
  these paths (cpop, clz) is shorter than the 32-bit add of the ALU.
* The carry-less product is split over the multiplier's two stages and uses its registers. Stage
  1 (X) forms the four 16x16 carry-less products of the operand halves (31 bits each; each
  product bit is a balanced XOR tree of at most 16 AND terms, four XOR levels) and writes them
  into the four partial-product registers of the multiplier in place of the integer partial
  products: the integer multiply's X path gains one 2:1 select (from the D/X register) after its
  17x17 products, and no register is added but the two selects of stage 2. Stage 2 (M) XORs them at their offsets 0, 16, 16 and 32 (at most three terms per bit,
  two XOR levels) into the 63-bit product and selects bits [31:0], [63:32] or [62:31]; that
  result is one more input of the multiplier's output select.

misa and the programs
~~~~~~~~~~~~~~~~~~~~~

* misa reads ``0x4000_1107`` with the extensions (RV32; A, B, C, I, M: bits 0, 1, 2, 8, 12) and
  ``0x4000_1105`` without them. Bit 1 (B) is set because Zba, Zbb and Zbs together form the B
  extension; this is the value that Spike reports for ``--isa=rv32imac_zba_zbb_zbc_zbs`` (Zbc
  has no misa bit), and the value that it reports with ``_zicsr_zifencei`` added. misa stays
  read-only (writes are ignored).
* Programs for the compute harts of a configuration with the extensions are compiled with
  ``-march=rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs -mabi=ilp32`` (program kind ``CMPZB`` in
  ``dv/tests/cases/programs.mk``); programs of kind ``CMP`` keep
  ``-march=rv32imac_zicsr_zifencei`` and run in both configurations.
* Spike runs the compute programs with ``--isa=rv32imac_zicsr_zifencei`` for bringup-min and
  with ``--isa=rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs`` for server-main. A program of kind
  ``CMP`` with a Spike log has both logs, ``build/sw/<name>.spike.log`` and
  ``build/sw/<name>.zb.spike.log``; a program of kind ``CMPZB`` has the second only. The
  top-level bench reads the log of its configuration's ISA (``.zb.spike.log`` when
  ``zb_ext`` is set), so that misa and every Zb encoding compare with Spike in both
  configurations.

Commit (stage W)
----------------

In priority order, for the instruction of hart h in W (not killed; with ``Cfg.recovery`` a
pending rollback trigger of the hart kills it before any of these, recovery unit chapter):

#. interrupt: if (mip & mie) != 0 with mstatus.MIE = 1 (not while single-stepping), the
   instruction does not execute; the interrupt is taken with mepc = its PC;
#. register-file parity error on a source operand read from the array: the hart stops in an error
   state (``rc_status_o.running`` = 0, nothing retires, no trap), ``err_o`` reports it; only a
   restart clears it. With checkpointing active for the hart (``Cfg.recovery``, recovery unit
   chapter) the parity error is a rollback trigger instead: the instruction does not execute, the
   hart does not stop, and the recovery unit rolls it back;
#. exceptions of the instruction: instruction access fault (1, fetch_error), illegal instruction
   (2), breakpoint (3: EBREAK without dcsr.ebreakm, or a trigger with action exception), ECALL (11),
   misaligned (4, 6), LSU fault (cause from ``lsu_rsp``, mtval = address);
#. debug entry: EBREAK with dcsr.ebreakm = 1 (cause 1) or a trigger with action halt (cause 2):
   the instruction does not execute, dpc = its PC;
#. memory instruction: ``lsu_rsp`` DONE: commits (load data written, retired); PARKED: commits to
   the LSU, the hart parks, its younger instructions are killed and the front end is redirected to
   pc + length; the instruction retires when its completion arrives; with ``lsu_rsp_next_i`` (a
   TCM load with the response slot): nothing is decided, commit = 1 is answered and the load
   stays in W for one more cycle (M is empty behind it), where its second ``lsu_rsp`` is handled
   as above (DONE or FAULT) after the checks 1 to 4 of that cycle;
#. otherwise the instruction retires: register write, CSR write, MRET (redirect to mepc,
   MIE = MPIE, MPIE = 1), WFI (sleep; younger killed; redirect to pc + length), FENCE.I DONE
   (redirect to pc + length), divide (commits; retires at its completion).

A trap writes mepc, mcause (interrupts with bit 31 set), mtval, MPIE = MIE, MIE = 0, and
redirects hart h to mtvec: direct mode BASE, vectored mode {BASE[31:7], cause, 00} for interrupts
(in vectored mode mtvec bits [6:2] read as zero). Only hart h's younger instructions are
flushed; other harts are not affected. Interrupt priority: MEI (11), MSI (3), MTI (7), then local
interrupts 16..31, lower number first.

mtval: the instruction bits for an illegal instruction (a compressed one in [15:0]), the PC for an
EBREAK, the address of the faulting halfword for an instruction access fault (the PC, or PC + 2
when only the second half of a 32-bit instruction faults); 0 where not listed.

``lsu_commit`` is driven for every ``lsu_rsp``: commit = 1 if no interrupt, parity stop, debug
entry or exception found before the LSU (a load or store trigger with action exception) is taken
for the instruction: it then commits (DONE, PARKED) or traps with the LSU fault (FAULT; for a
firewall fault the load-store unit logs an event, D-cache chapter, Errors); else 0, as for every
response of a killed instruction (flush, restart). The answer does not depend on the response's
status. ``lsu_flush_o[h]`` is high in a cycle in which W kills hart h's younger instructions
(trap, park, WFI, MRET, FENCE.I, debug entry, parity stop). Requests of hart h accepted in that
cycle or the one before are answered with commit = 0 when their responses arrive; the LSU may
drop them earlier (cancel misses) and may omit their responses. Every other accepted request must be answered by ``lsu_rsp`` two cycles later.

Parked completion: ``lsu_cpl`` for a parked hart is accepted (``lsu_cpl_ready_o``) when no divider
completion is injected. It writes rd (load, LR, AMO old value, SC result) three cycles later at W
and produces the retire record then, or traps with ``lsu_cpl.cause`` (mtval = address) if
``fault``. A completion of a FENCE.I redirects the hart to pc + length. The hart issues again from
the cycle after the completion is accepted.

Divider: one radix-4 unit shared by all harts. The divide's X stage starts it (owner = hart);
the hart issues nothing younger; the divide commits at W and the result is injected at D when the
unit finishes (about 20 cycles after start); the unit is free again then. A flush of the owner at
W (trap or interrupt of an older or the divide itself) kills it and frees the unit.

Retire record
-------------

``retire_o`` is valid in the cycle after W for each retired instruction (or completion) and each
taken trap: hart, PC, raw instruction (compressed in [15:0]), rd_we/rd/rd_wdata (x0 writes are not
reported as writes), mem_valid/mem_write/mem_addr/mem_wdata/mem_be for loads, stores, AMO, LR and
SC, trap = 1 and cause = mcause value for a trap (the PC is that of the trapping instruction),
priv = 3 (machine mode), tval = the mtval written by a trap (0 for an interrupt and for a
retired instruction; registered only with ``Cfg.trace``, 0 without). ``rollback`` is 0 in these
records; with ``Cfg.recovery`` a rollback presents a rollback record (recovery unit chapter,
Retire records: ``trap`` = 1, ``rollback`` = 1, ``pc`` = checkpoint PC, ``cause`` = trigger code,
``tval`` = the number of the hart's records that it undoes).
mem_wdata of a store or SC: rs2 as read, not masked to the access size (mem_be gives the bytes);
undefined for loads and LR.
The raw instruction of an instruction access fault is 0 when its first halfword faults; when only
the second half of a 32-bit instruction faults, bits [15:0] hold the first half and bits [31:16]
are 0.
For an AMO, mem_wdata is the value written (the AMO function of the old word, which is rd_wdata,
and rs2), computed from the registered record between its flops and the output; a failed SC
(rd = 1) reports no memory access, and neither does a cache-block operation (Zicbom, mem_valid =
0: it writes back or invalidates a line and loads or stores none of the hart's data, as the
reference model and Spike log it). minstret counts retired instructions, not traps.

CSRs
----

mstatus (MIE, MPIE writable; MPP reads 11), mstatush (0), misa (0x4000_1105: RV32 I, M, A, C;
0x4000_1107 with ``zb_ext``: B added; writes ignored),
mvendorid, marchid, mimpid (0), mhartid (1..N), mtvec (MODE bit 0: 0 direct, 1 vectored), mepc
(bit 0 reads 0), mcause, mtval, mscratch, mie (bits 3, 7, 11, 16..31), mip (read-only: MSIP,
MTIP, MEIP and local bits 16..31 from ``irq_i``, one flop delay), mcycle(h), minstret(h),
cycle(h), time(h) (from ``mtime_i``), instret(h). Writes to read-only CSRs (address bits
[11:10] = 11) and accesses to any other address are illegal instructions; dcsr (0x7B0) and dpc
(0x7B1) are reachable only through the debug access port. All CSRs, the counters included, reset
to 0, at reset and at a restart (mstatus.MPP reads 11); mcycle counts every cycle of the hart while it is not held in reset.
A CSR write of a counter half replaces that half and drops the counter's increment of its cycle
(the writing instruction is not counted by minstret); the other half keeps the counter's value.
Implementation (both configurations): the count of a cycle (a cycle not inhibited for mcycle, an
instruction retired at W and not inhibited for minstret) is held in a pending bit and added at
the next edge; a counter's value, which reads, the window and the half that a write keeps take, is
its register plus its pending bit. The retirement, which follows the load-store unit's response
late in the W cycle, thus only loads a flop, and the 64-bit increment is of flops, selected by a
flop; the values read are those of the rules above.

With ``Cfg.recovery`` the CSR file of each hart has two more ports for the recovery unit's
checkpoint CSR words (recovery unit chapter, State per hart): a flag per word, a flop, set in
the cycle after a write of its CSR: mstatus (MIE, MPIE) word 0, mie 1, mtvec 2, mepc 3, mcause
4, mtval 5, mscratch 6 (a CSR instruction's write at W and an abstract CSR write set the flag of
their CSR, trap entry the flags of mstatus, mepc, mcause and mtval, MRET that of mstatus, the
restart's clear, the redundant-thread load and the restore write all seven), all seven after
reset; and a restore write port, which
writes those seven CSRs at once from the unit's corrected copy in one cycle of a rollback (the
hart is killed then: the write never meets a CSR instruction's write, a trap, an MRET or the
load, an assertion checks it). The restore write is the last choice of the CSRs' next-state
selection, its select an AND of two flops of the unit and its data the copy's flops; restart
and reset have priority.

With ``Cfg.zihpm`` (server-main) the hart also has the performance-monitor CSRs of the section
Performance monitors: mcountinhibit (0x320), mhpmevent3..31 (0x323..0x33F), mhpmevent3h..31h
(0x723..0x73F), mhpmcounter3..31 (0xB03..0xB1F), mhpmcounter3h..31h (0xB83..0xB9F) and their
read-only views hpmcounter3..31 (0xC03..0xC1F) and hpmcounter3h..31h (0xC83..0xC9F); mie bit 13
(LCOFIE) is writable and mip bit 13 (LCOFIP) is the counter-overflow interrupt. Without
``zihpm`` (bringup-min) every one of these addresses is an illegal instruction, mie bit 13 reads
0, and the pipeline has none of this logic.

Performance monitors
--------------------

With ``Cfg.zihpm`` set (server-main) every compute hart, and the control core (control core
chapter, section Performance monitors), implements the machine counter setup of the RISC-V
privileged specification (chapters Zicntr and Zihpm, section Machine Counter-Inhibit Register)
with eight programmable counters and the counter-overflow interrupt of the Sscofpmf extension.
This section is the definition for both kinds of hart; the control core's differences are in its
chapter. Without ``zihpm`` (bringup-min) none of this logic exists: mcycle and minstret count as
described in the section CSRs and every address below is an illegal instruction.

Registers
~~~~~~~~~

=========================== ============= ===== ==============================================
CSR                         address       reset behaviour
=========================== ============= ===== ==============================================
mcycle, mcycleh             0xB00, 0xB80  0     64 bits, + 1 every cycle unless CY is set in
                                                mcountinhibit
minstret, minstreth         0xB02, 0xB82  0     64 bits, + 1 per retired instruction unless IR
                                                is set; a read returns the count of the
                                                instructions retired before the reading one
mhpmcounterK, mhpmcounterKh 0xB00 + K,    0     K = 3..10: 64 bits, + the number of events of
                            0xB80 + K           the selected kind in each counted cycle
mhpmcounterK, ...Kh         K = 11..31    0     read-only 0 (writes are ignored, not illegal)
mhpmeventK                  0x320 + K     0     K = 3..10: [3:0] EVENT (event number of the
                                                table below; all 16 values are kept, 0 and
                                                13..15 count nothing); [31:4] read 0
mhpmeventKh                 0x720 + K     0     K = 3..10: [31] OF (overflow), [30] MINH
                                                (do not count in M mode); [28] UINH on the
                                                control core only (do not count in U mode;
                                                reads 0 on a compute hart); other bits read 0
mhpmeventK, mhpmeventKh     K = 11..31    0     read-only 0 (writes ignored)
mcountinhibit               0x320         0     [0] CY, [2] IR, [10:3] HPM3..HPM10: 1 stops the
                                                counter; [1] (TM) and [31:11] read 0
hpmcounterK, hpmcounterKh   0xC00 + K,    -     K = 3..31: read-only views of mhpmcounterK(h)
                            0xC80 + K
mie bit 13 (LCOFIE)         0x304         0     writable: enables the overflow interrupt
mip bit 13 (LCOFIP)         0x344         0     read-only: the OR of the OF bits of counters
                                                3..10 (see Overflow)
=========================== ============= ===== ==============================================

Every register resets to 0, at reset and at a restart of the hart (as every CSR does). A hart
halted by the debugger keeps counting (dcsr.stopcount is 0). A checkpoint and a rollback of the
recovery unit leave the counters, mhpmevent and mcountinhibit as they are: they are not part of
the checkpoint.

Events
~~~~~~

The EVENT field of mhpmeventK selects what counter K counts. Each event is counted where it is
detected, in the cycle named here, for the hart named by the request or by the unit's per-hart
state; a cycle may carry several events of one kind (the "per cycle" column), and every one is
counted. A dash in the control-core column means that the event does not exist there: the counter
does not change (control core chapter, section Performance monitors, defines the others).

=== ======================= ========= ====== =================================================
no. event                   per cycle cc     definition for compute hart h
=== ======================= ========= ====== =================================================
0   none                    0         yes    nothing is counted
1   I-cache access          0..1      \-     a fetch-block lookup of hart h that the I-cache
                                             answers in F2 while the fetch is live (not
                                             dropped before F2 by a redirect or an earlier
                                             miss of h); ITCM fetches and fault blocks are not
                                             I-cache accesses
2   I-cache miss            0..1      \-     an I-cache access of event 1 answered as a miss
                                             (the line is absent, or a parity error
                                             invalidated it): the hart waits for the refill
3   D-cache access          0..1      \-     a load (LB, LBU, LH, LHU, LW) of hart h to a
                                             cacheable external segment with the D-cache
                                             enabled, counted in the cycle in which the
                                             load-store unit answers it in W and the pipeline
                                             commits it (``lsu_commit`` = 1). A replay of a
                                             parked load is not counted again; stores, LR, SC,
                                             AMOs, TCM and uncached accesses are not D-cache
                                             accesses
4   D-cache miss            0..1      \-     a D-cache access of event 3 whose word is found
                                             neither in the cache, nor in a fill buffer, nor in
                                             the store buffer: it parks for a line fill (it
                                             joins a busy MSHR, allocates a free one or waits
                                             for one), or its cache word has a double-bit
                                             error (it is replayed as a miss). A load that
                                             waits for an overlapping store-buffer entry is
                                             not a miss; with the write-back D-cache a load
                                             of a line that the eviction buffer holds (it
                                             waits for the write-back, then refills) is one,
                                             and a store's write-allocate is none
5   MSHR-full stall         0..1      \-     a cycle in which hart h has a committed load miss
                                             parked waiting for a free MSHR (every MSHR busy
                                             with another line)
6   store-buffer-full stall 0..1      \-     a cycle in which the head of hart h in D is a
                                             memory instruction (load, store, AMO, LR, SC,
                                             FENCE, FENCE.I), hart h may issue, and the
                                             load-store unit does not accept requests because
                                             the store buffer cannot keep an entry for the
                                             store in X and for each store in M and W. These
                                             cycles are also counted by event 9
7   branch mispredict       0..1      yes    a mispredict of hart h detected in X (its
                                             predictor update, with mispredict set, is
                                             presented in the cycle after X): a branch, JAL or
                                             JALR whose
                                             direction or target differs from the front end's
                                             prediction, or a non-control-flow instruction
                                             fetched with a taken prediction. Counted when the
                                             instruction is not killed in its X cycle; an
                                             older instruction's trap at W may still kill it
8   fetch-buffer empty      0..1      yes    a cycle in which hart h may fetch (started,
                                             running, not sleeping, halted, parked, quiescing
                                             or stopped: ``fetch_en_o`` is high) and its fetch
                                             buffer presents no head instruction
9   issue hazard            0..1      yes    a cycle in which hart h has a valid head, may
                                             issue, and is held by a hazard of the section
                                             Issue and hazards: a load or multiply result that
                                             it needs still in flight, a CSR instruction
                                             waiting for older instructions, a memory
                                             instruction while the load-store unit is not
                                             ready, a divide while the divider is busy.
                                             Cycles lost to another hart in the round-robin, to
                                             a completion injection or to a response slot are
                                             not counted
10  TCM arbitration loss    0..2      yes    per TCM subsystem port of the compute core (its
                                             instruction fetch port and its data port): a
                                             cycle in which a request carrying hart h is
                                             presented and not granted (a higher-priority
                                             master won, the bank is busy with a
                                             read-modify-write, or the init engine runs)
11  fast-page wait          0..1      \-     a cycle in which a context-queue pop of hart h
                                             waits in its waiting slot of the fast-page
                                             responder (nothing to pop yet)
12  corrected error         0..6      yes    an error event of severity corrected carrying
                                             hart h, presented to the error management unit
                                             by the ITCM, either DTCM bank, the I-cache, the
                                             D-cache or the D-cache store update (each at most
                                             one a cycle). Scrubber, voter and bus-error
                                             events are not counted
13  reserved                0         \-     nothing is counted (14 and 15 likewise)
=== ======================= ========= ====== =================================================

Counting, inhibit and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Counter K counts in a cycle unless mcountinhibit.HPMK is set or MINH is set (a compute hart is
  always in M mode, so MINH stops it as HPMK does). The counter adds the number of events of its
  kind in that cycle, 0 to 6, to its 64-bit value.
* Every event is registered once at the unit that detects it (the event tap), the counter module
  registers each counter's selected event count (applying the inhibit bits of that cycle), and the
  counter adds it at the next edge. An event of cycle t is in the counter at the end of cycle
  t + 2: a CSR read (in X) or a window read in cycle t + 3 or later includes it, one in cycle t + 2
  or earlier does not. Two events come from flops of their units without a further tap: a
  fast-page wait (11) is the voted state of the hart's waiting slot in cycle t, and a
  corrected-error event (12) is the event presented to the error management unit in cycle t
  (registered by the unit that reports it); both are in the counter at the end of t + 1. mcycle
  and minstret count as before: mcycle in the cycle itself, minstret at the edge that ends the
  retiring instruction's W cycle. They follow a write of mcountinhibit from the write's own
  cycle: the CSR instruction that sets IR is not counted by minstret, the one that clears IR is
  (the instruction is counted as the value it writes says, as an instruction-set simulator
  counts it), and mcycle does not advance at the edge of a write that sets CY.
* A write of mcountinhibit, mhpmeventK or mhpmeventKh that takes effect at the end of cycle w
  (a CSR write at W, or a window write) governs the events of cycle w and later: the selection
  in cycle w + 1 takes the taps of cycle w. Events of cycle w - 1 and earlier are counted with
  the old setting. The write of a CSR instruction takes effect at its W stage, and the hart's
  next instructions may already be in M and X then: the events of a younger instruction of the
  same hart that occur in its D or X stage before that cycle (a mispredict of a branch or jump
  right after the write, a hazard of the next instruction) follow the old setting. An
  instruction that is to be counted exactly is placed at least three instructions after the
  write (or after an instruction that waits for the write, such as a CSR read).
* Write: a CSR write (in W) or a window write of a counter half replaces that half at the end of
  the cycle; the increment of that counter in that cycle is dropped, and nothing carries into the
  other half. Events of the two cycles before the write that are still in flight are added to the
  written value. The same rule holds for mcycle and minstret (their increment of the write cycle
  is dropped; the writing instruction is not counted by minstret).
* Read: the two halves of a counter are read separately; software reads the high half, the low
  half and the high half again, and repeats when the high half changed.

Overflow
~~~~~~~~

* When the addition of the increment to counter K carries out of bit 63 (the counter wraps from
  a value within 6 of 2^64 - 1 past 0), OF of mhpmeventKh is set at the same edge and the counter
  keeps the low 64 bits of the sum (it keeps counting). A write of the counter in that cycle wins:
  no wrap, no OF. mcycle and minstret have no overflow bit.
* OF stays set until software writes 0 into it (CSR write of mhpmeventKh, or a window write). A
  wrap in the cycle of such a write sets OF: the overflow is not lost.
* mip.LCOFIP (bit 13) is the OR of the OF bits. It is read-only: it clears when software has
  cleared every OF bit (a write of mip leaves it unchanged; the Sscofpmf extension lets software
  write it, this implementation derives it from the OF bits so that no overflow is missed).
  With mie.LCOFIE (bit 13) set it is a local interrupt of the hart: cause 13 (mcause
  0x8000_000D), priority below MEI, MSI and MTI and above the local interrupts 16..31. On a
  compute hart mip passes the OF bits through its interrupt register: OF set at the end of cycle
  t, LCOFIP reads 1 in cycle t + 2 and the interrupt can be taken at W in that cycle; WFI wakes
  on it like on any other enabled interrupt.

Window of the control core
~~~~~~~~~~~~~~~~~~~~~~~~~~

The control core reads and writes each compute hart's counters, mhpmevent registers and
mcountinhibit through the hart's performance-monitor window in the compute-core register block
(private segment; register map, section Compute core), so that firmware sets up, reads and clears
a profile of a running hart without stopping it and without code on the hart. The AXI subordinate
and the debug system bus read it only; compute harts are denied. The window shows the hart's own
registers (the same flops as its CSRs): a window write is a write of that CSR, with the write rule
above, and the hart's CSR reads return it. In a cycle in which the hart's own CSR write (W) and a
window write name the same register, the CSR write wins and the window write is lost (no error);
writes to different registers in one cycle both take effect. Byte strobes are honoured byte by
byte. The window is read/write, not read only, because profiling a hart that runs another
program requires selecting its events from outside; the cost is a second write port on the
counter registers.

Instruction-set simulator comparison
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An instruction-set simulator does not model the events, the timing of the counters or the
window. The retire scoreboard therefore masks the read data of mcycle(h), cycle(h), the
mhpmcounterK(h) and hpmcounterK(h) for K = 3..10, and mip while an OF bit is set. Only a counter
that has not counted since the program last wrote it (inhibited by mcountinhibit or MINH, or
selecting event 0, 13, 14 or 15 throughout) reads the value that the program wrote, which a
simulator that implements the counter as storage also returns. minstret compares with the
simulator as before while IR is clear. mhpmevent, mhpmeventh (without OF) and mcountinhibit read
the legalized values of this section; a simulator may legalize them differently, so a test
that writes them compares them with this section, not with the simulator. Counters 11..31 and
their event registers read 0.

Structure and timing
~~~~~~~~~~~~~~~~~~~~

``idscp_cp_hpm`` holds one hart's counters (``g_hart[h].g_hpm.u_hpm`` in ``idscp_cp_top``). The
taps are registered in the unit that detects the event: ``idscp_fe_top`` (``hpm_o``: I-cache
access and miss, fetch buffer empty), ``idscp_dc_top`` (``hpm_o``, ``hpm_sb_full_o``: D-cache
access and miss from the W stage, MSHR wait from the parked slots, store-buffer room from the X
stage), ``idscp_tcm_top`` (``hpm_fetch_loss_o``, ``hpm_data_loss_o``), ``idscp_ctq_top``
(``fp_wait_o``, the voted slot state) and ``idscp_cp_top`` itself (the issue stage's hazard and
memory-wait flags, and the registered predictor update). ``idscp_top`` counts the corrected
events of each hart from the registered error-port events. Timing: the selection of each
counter is a 16-way multiplexer of registered taps into a register; the counter's next state is
a 64-bit add of that registered 3-bit count (a carry-increment of the upper bits) and the write
multiplexer; a CSR read adds the register-index decode and a 40-way word multiplexer to the X
stage's CSR read; the window read is a multiplexer of the harts' views, registered by the
responder. None of these paths has been through synthesis timing in this revision.

Verification status (performance monitors)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run by the designer (scratch testbenches, not part of the test suite): ``idscp_cp_hpm`` and
``idscp_cc_hpm`` against a behavioural model of this section (random events of every kind at
their maximum counts, CSR and window writes with random strobes, counters written near 2^64 so
that they wrap, restarts; the control core's MINH and UINH with random modes), 200,000 cycles
each on three seeds, assertions on: no mismatch, about 300 wraps per run for the compute hart and
6,800 for the control core. The cases include the two halves of one counter written in the same
cycle by the CSR port and the window, and mcycle and minstret across writes of CY and IR.
Bring-up netlist: Yosys (``synth -flatten -run :fine``, then ``opt -full``) of
``idscp_top_bringup_min`` gives identical statistics (the count of every cell type and of the
wires; 24,853 coarse cells) for this revision and for the revision before the performance
monitors; after the generic mapping (``synth -flatten``) the flop counts
are identical and the gate count is 565,019 against 564,976, the difference being the
technology mapper's choice of gates for the same logic. The tests of the test plan's section on
the performance monitors check the events and counters at the top level.

Run control
-----------

* After reset every hart is held. When ``run`` is 1 and the hart has not been started since reset
  or restart, the pipeline presents ``redirect_w_o`` to ``restart_pc`` and the hart starts.
* A hart halted by the debugger before that start: dpc reads ``restart_pc`` (the value the run
  controller presents now, the PC the hart will start at) and an abstract write of dpc is
  ignored; a resume only leaves the halt (no redirect), and the hart starts at ``restart_pc``
  when ``run`` is 1. A start taken while the hart is halted (``run`` set during the halt) loads
  dpc with ``restart_pc`` and the hart stays halted, so a resume continues there.
* ``run`` = 0: fetch gated (``fetch_en_o`` = 0) and issue stops at an instruction boundary;
  instructions in flight complete. Setting ``run`` resumes issue in the next cycle.
* ``quiesce_req``: fetch gated, issue stopped; the hart's in-flight instructions drain (at most
  three cycles; a younger instruction killed by an older one's trap is dropped), a committed
  divide completes; ``quiesced`` = 1 when no instruction of the hart is in X, M or W, its divide
  is done, and ``fe_idle_i[h]`` and ``lsu_idle_i[h]`` are high. A parked hart is not waited for:
  the epoch change that the run controller makes with the quiesce request cancels a request
  parked before it, and no completion follows; ``lsu_idle_i[h]`` stays low while the LSU still
  holds the request or presents its completion. A completion that the LSU still presents after
  the epoch change, for a request parked in the older epoch, is accepted and dropped (the
  pipeline records the epoch of every park): nothing of the old epoch retires. The hart then
  reports ``quiesced`` while ``parked`` is still 1. Dropping ``quiesce_req``
  without a restart resumes the hart where it stopped.
* ``restart`` pulse (one cycle, from the run controller's flop), taken in any state: quiesced, or
  forced by the run controller's quiesce timeout on a hart that still has instructions in
  flight, a divide, a parked request or responses outstanding. In the pulse cycle every
  instruction of the hart is killed: this cycle's issue or completion injection, X, M, and W
  (the W instruction does not commit: no register, CSR or memory effect, no retire record, no
  redirect, ``lsu_commit`` = 0 for its response); the hart's divide is killed and the unit
  freed. The park, sleep, error, debug halt, single-step and resume states clear, the CSRs take
  their reset values, and a 31-cycle walk writes zero into x1..x31 through the hart's write port
  (``quiesced`` stays 0 during the walk); then the hart is started at ``restart_pc`` when
  ``run`` is 1.
* Late LSU traffic of a restarted hart: requests accepted in the pulse cycle or the two cycles
  before are answered with commit = 0 when their responses arrive (their stage registers keep
  ``lsu_wait``, as after a W flush). An ``lsu_cpl`` of the hart presented in the pulse cycle is
  dropped when accepted (in that cycle, or later behind a divider completion). The load-store
  unit takes the same restart pulse and cancels the hart's parked request in any epoch (also one
  that parked while ``quiesce_req`` was already high, in the current epoch): no completion of it
  follows, its ungranted requests are cancelled, its late responses complete nothing, committed
  stores drain, and a line fill it started completes into the cache. The pipeline does not wait
  for a completion before starting the hart: a completion already presented in the pulse cycle
  and not accepted then (the divider injected in that cycle) is accepted and dropped in a later
  cycle of the register walk (the divider injects at most one cycle in a row); an assertion
  checks that this happens before the walk ends. No completion of a request issued before the
  restart is injected into the restarted hart.

Recovery (``Cfg.recovery``; the recovery unit chapter gives the rules): the unit's rollback kill
of hart h, a one-cycle pulse from a flop of the unit, kills like a restart pulse (issue, completion
injection, X, M, W, divide; the load-store unit takes it on its restart input) and clears park,
sleep and error, but keeps the CSRs, the debug state and the started state. While the unit
restores the hart (``rcv_busy``) the hart is neither issued nor fetched; the restore writes
x1..x31 through the hart's write port and the seven writable CSRs through the CSR file's
restore port (section CSRs), and the unit's resume request presents ``redirect_w_o`` to
the checkpoint PC through the same W redirect slot as a start or debug resume. The hart is not
issued while its recovery buffer has fewer than four free entries. An escalation stops the hart as
a parity stop does (error state until a restart); the stopped hart quiesces like a parity-stopped
one once its committed stores are acknowledged (the unit's busy flag is low while stopped). Every register write of the hart but the
restore writes (W, walk, abstract access) is also written into the unit's log; every store
committed at W of a hart with checkpointing active goes to its held-store queue instead of the
store buffer.

Status: ``running`` = started, run, not halted, not sleeping, no error; ``sleeping`` (WFI),
``parked`` (waiting on ``lsu_cpl``), ``quiesced``, ``halted`` (debug halt).

WFI and interrupts
------------------

WFI retires at W, kills the hart's younger instructions, redirects to pc + length and sleeps: the
hart is not issued and fetch is gated until (mip & mie) != 0 (regardless of mstatus.MIE), a halt
request, a quiesce request or a restart. Interrupt lines are registered once; the pending decision
is registered again (interrupts are taken two cycles after a line rises, at the next instruction
of the hart that reaches W).

Debug
-----

* ``halt_req`` (level): the hart stops issuing, drains, waits for a committed parked request or
  divide, then halts (``halted`` = 1, cause 3, dpc = PC of the next instruction).
* EBREAK with dcsr.ebreakm, trigger with action halt: halt at W as above with dpc = the
  instruction's PC (not executed).
* ``resume_req`` pulse on a halted hart: leaves halt and redirects to dpc (a hart not yet
  started: see Run control). If ``step`` is 1 the hart issues exactly one instruction
  (interrupts disabled) and halts again with cause 4 after it retires or traps (dpc = next PC,
  the handler's entry after a trap).
* Abstract access (``acc_valid`` pulse) on a halted hart: GPR (``acc_csr`` = 0, ``acc_addr[4:0]``,
  x0 reads 0 and ignores writes) or CSR (``acc_csr`` = 1, any CSR of the list above plus dcsr and
  dpc; read-only CSRs ignore writes). ``acc_done`` pulses two cycles later with ``acc_rdata`` (the
  old value for a write). On a running hart or an unknown CSR: ``acc_done`` with ``acc_error``.
  dcsr: xdebugver 4, ebreakm (bit 15), cause (bits 8:6), step (bit 2), prv 3.
* Triggers: ``exec`` matches the PC of an instruction in X, ``load``/``store`` the effective
  address of a load/store (AMO, LR, SC count as both); a match is ((addr ^ trig.addr) & ~mask) ==
  0. A matching instruction does not execute: breakpoint exception (cause 3, mtval = PC for exec,
  address for load/store) or debug halt (cause 2).

Register file and errors
------------------------

31 x 32 bits plus one even-parity bit per word per hart, in flops, written only at W (one port).
A parity mismatch on a used source operand read from the array stops the hart at W before the
instruction commits and raises ``err_o`` (src ERR_SRC_CMP_RF, sev SEV_UNCORRECTED, hart id, addr =
PC, syndrome = register number) in the next cycle. On a hart with checkpointing active
(``Cfg.recovery``) the instruction does not commit either, but the hart does not stop: the
recovery unit rolls it back, and ``err_o`` carries the unit's rollback event (ERR_SRC_RCV,
corrected, addr = checkpoint PC, syndrome with the trigger code and the register) instead of the
ERR_SRC_CMP_RF event. The write port also takes the recovery unit's restore writes (after the
reset walk, before W).

Error injection: the codeword of a register is 33 bits, bits 0..31 the data bits 0..31 and bit 32
the even parity bit. While ``rf_inj_i[h].armed`` is set, hart h's next register write (W, the
reset walk or a debug access write) is written with codeword bit ``bit_a`` flipped, and ``bit_b``
too when ``two`` is set (the 7-bit index covers all 33 bits; an index past 32 flips nothing).
``rf_inj_done_o[h]`` is high in the cycle after that write, from a flop (the write enable AND
the armed control, registered), that is in the cycle of the write's retire record for a W-stage
write. The injection register clears ``armed`` at the end of the done cycle; in the done cycle
the register file masks the still-armed control with its done flop, so a write in that cycle is
not flipped and exactly one write takes the injection. The flip and the done pulse are formed
in ``idscp_cp_regfile``.

LR/SC reservation and traps
---------------------------

The specification clears a hart's reservation on a trap ("any other write to the granule, a
restart or a trap clears it"). ``resv_clear_o[h]`` is a one-cycle pulse, from a flop, in the cycle
after a trap (exception or interrupt) of hart h is taken at W; the top level ORs it with the run
controller's clear into the TCM subsystem's ``resv_clear_i``. A debug halt entry and a
register-file parity stop are not traps and do not pulse it.

Additional rules
----------------

* The register zero walk also runs for 31 cycles after reset; a hart cannot start before it has
  finished (``running`` and ``quiesced`` stay 0 during the walk).
* A ``restart`` pulse is taken whether or not the hart is quiesced (see Run control); the
  quiesce timeout of the run controller forces its completion.
* An ``lsu_cpl`` for a hart that is not parked is accepted and dropped. An assertion flags it
  unless the hart restarts in that cycle or the completion was presented, not accepted, in
  its restart cycle. An ``lsu_cpl`` for a hart parked in an older epoch is accepted and dropped.
* ``lsu_req_o`` is not held when ``lsu_req_ready_i`` is low: the instruction is replayed from the
  front end instead (it is not a valid/ready request that waits).

Clock gating
------------

With ``Cfg.clock_gating`` (server-main; off in bring-up, where no gate and no enable logic
exists) two gates of the common clock-gate cell ``idscp_clock_gate`` sit in this unit. Each gate
sits in the module that holds its flops, next to them; its enable is computed from flops of the
rising edge of ``clk_i`` through a few gates and is captured by the cell while ``clk_i`` is low,
so an enable that is high in cycle t lets the edge at the end of cycle t through. ``test_en_i``
(the top level's scan-test input) forces both gates open. Nothing else of the pipeline is gated:
the stage registers, the CSRs, the hart control, the multiplier and the performance monitors
stay on ``clk_i``.

Register file of hart h (``g_hart[h].u_rf``, ``idscp_cp_regfile``):

* Gated flops: the array x1..x31 (33 bits each; ``mem_q``), clocked by ``clk_gated``. The done
  flop of the error injection stays on ``clk_i``.
* Enable ``rf_cg_en[h]`` (``cg_en_i`` of the register file), formed in ``idscp_cp_top``: the
  hart's reset or restart walk is running (``walk_we``, the hart control's ``walking_q``), or the
  recovery unit presents a restore write (``rcv_rf_we``, from its flops), or the W register holds
  a live instruction of the hart (``w_valid_q`` and ``w_q.hidx`` = h), or the hart performs an
  abstract access (``acc_active``: the access flop and the halted flop). These are every source
  of the write port, each taken at its flops before the late qualifiers (the W stage's commit
  decision, the access's legality), so the enable is a superset of the write enable: two-bit
  compare, AND and a four-input OR after flops.
* The gate is therefore closed while the hart sleeps (WFI), is held by its run bit, is
  quiesced, stopped by an error or halted without an abstract access, and in every cycle in
  which the hart has no instruction in W.
* Wake-up: the gate is open in the cycle of every write, so the first write after any wake
  event (the run controller's run bit, an interrupt that ends a WFI, a resume, a restart, a
  rollback) is clocked at the edge that ends its W, walk, restore or access cycle: zero cycles of
  wake-up, and no latency changes (the run controller's one-cycle wake, the WFI wake on an
  interrupt, the 31-cycle walk, the two-cycle abstract access keep their figures).
* Reads are combinational from the array and need no clock.
* Assertion (``RfGateComplete``): with the enable low the write enable is low, that is, the
  array's next state equals its present state.

Divider (``u_div``, ``idscp_cp_div``):

* Gated flops: the datapath (``dividend_q``, ``divisor_q``, ``divisor3_q``, ``quotient_q``,
  ``remainder_q``, ``result_q`` and the sign and operation flags), clocked by ``clk_gated``. The
  control (``state_q``, ``owner_q``, ``cnt_q``) stays on ``clk_i``.
* Enable ``cg_en``: the state is ``DIV_ABS``, ``DIV_TRIPLE``, ``DIV_ITER`` or ``DIV_SIGN``, or
  ``start_pend_i`` is high: the X register holds a live divide (``x_q.valid`` and
  ``x_q.dec.is_div``, not a completion, ``x_q.cpl``: flops of ``idscp_cp_top``; a superset of
  ``start_i``, which adds the kill and the fetch-error terms of X). A three-bit state decode and an OR after flops.
* The gate is closed while the unit is idle (``DIV_IDLE`` with no divide in X) and while it
  holds a finished result (``DIV_DONE``, until the completion takes it: ``result_q`` is read
  without a clock).
* Wake-up: a divide in X in cycle t opens the gate for the edge that ends t, the edge at which
  the operands are captured: zero cycles; done from t + 20 as without gating.
* Assertion (``DivGateComplete``): with the enable low the state is ``DIV_IDLE`` without a start
  or ``DIV_DONE``, the two states in which the datapath keeps its value.

Reset: the gated flops have no reset. The register file's walk after reset and after every
restart writes every register with its gate open; the divider's datapath is written at the start
of every operation before it is read. With no reset flop behind them, these gates need no edge
in reset and have no reset term (the front end's and the debug module's gates, whose flops have
an asynchronous reset, are open while the reset is asserted).

Run with the gates (server-main), the assertions above active: ``make test TESTS="cmp
top_rand_mt top_rand_cmp top_ipc top_ipc4 top_dbg_muldiv top_restart_unc"`` passes, and the
cover properties ``CovRfGateWake`` and ``CovDivGateWake`` record gates that close and open
again. The test plan's ``top_cg_hart`` (register files) and ``top_cg_div`` (divider) measure the
closed gates and the wake-up (section Clock gating).

Microarchitecture
-----------------

Files (all in ``rtl/cmp_pipeline``):

==========================  =================================================================
Module                      Function
==========================  =================================================================
idscp_cp_pkg                decoded instruction and pipeline register types
idscp_cp_top                pipeline registers, kills, redirect/update/retire registers, harts
idscp_cp_issue              D: hazards from the heads' predecode, round-robin, per-hart RVC
                            expand and decode, operands
idscp_cp_rvc_expand         RV32C to RV32 expansion
idscp_cp_decode             RV32IMA, Zicsr, Zifencei decoder with CSR legality, and Zba, Zbb,
                            Zbc, Zbs with ``zb_ext``
idscp_cp_regfile            31 x 33-bit flop register file, two read ports, one write port
idscp_cp_xstage             X: forwarding, ALU, branch, AGU, LSU request, CSR value, triggers
idscp_cp_mul                two-stage multiplier (17x17 partial products, carry-select sum;
                            carry-less products with ``zb_ext``)
idscp_cp_bitmanip           X: Zbb and Zbs results from the operands and the comparator (with
                            ``zb_ext``)
idscp_cp_div                shared radix-4 divider with ownership and kill
idscp_cp_csr                per-hart CSRs, counters, interrupt pending and priority
idscp_cp_hpm                per-hart performance monitors (``zihpm``): mcycle, minstret,
                            mhpmcounter3..10, mhpmevent, mcountinhibit, window, overflow
idscp_cp_wstage             W: event priority, commit, traps, LSU commit answer, records
idscp_cp_cpl                parked and divide records, completion injection
idscp_cp_hart_ctrl          per-hart run, sleep, park, error, debug and reset-walk state
idscp_rcv_top               recovery unit (``rtl/recovery``, ``Cfg.recovery``; its chapter)
==========================  =================================================================

* Pipeline registers: D/X (``dx_t``), X/M and M/W (``ex_t``). Only ``valid`` and ``lsu_wait``
  are reset; payloads are written when their stage receives an instruction. A kill clears
  ``valid`` at the stage boundary; ``lsu_wait`` survives so that W can answer the LSU response
  of a killed memory instruction with commit = 0.
* Kills of hart h: a W flush kills h's instructions moving into X (this cycle's issue), M and
  W; an X redirect kills this cycle's issue of h. In the following cycle the registered redirect
  is presented and h is not issued, so the front end's stale head is never issued. A restart
  pulse of h kills like a W flush of h and in addition the instruction in W (it is not live),
  this cycle's completion injection of h and h's divide; it does not raise ``lsu_flush_o`` (the
  LSU sees ``lsu_commit`` = 0 for every response of h that follows). The start redirect after
  the register walk makes the front end drop whatever it still holds of h.
* Restart bookkeeping per hart (``idscp_cp_hart_ctrl``): the epoch of the last park (2 bits,
  written with the park) and a flag for a completion presented but not accepted in the restart
  cycle. ``idscp_cp_cpl`` drops the hart's ``lsu_cpl`` while the flag is set, in the restart
  cycle, and while the hart is parked in an older epoch. The flag does not hold the start.
* Timing paths at 2.5 ns: D: fetch-buffer flop, head select with the predecode join, hazard
  compare, arbiter, then the pop into the fetch buffers (their compaction and residue loads) and
  the head mux into the D/X flop; the RVC expand and decode of each head, and the register read
  (31:1 mux per hart, then hart mux, parity tree, W write-through mux), run in parallel with the
  hazard compare and the arbiter and meet the grant at the head mux. X: forwarding mux (3:1),
  then one 32-bit adder on each path (ALU sum; branch target; pc + length; branch compare) and
  the redirect/flop logic; the AGU sum drives ``lsu_req_o.addr`` directly. ``lsu_req_valid_o``
  (and the replay) take the forwarding mux and
  the low two sum bits (misaligned check) only: the D-cache loads its M-stage registers with it. The restart pulse comes from a flop of the run controller; it is
  one more early input of the kill terms, of W's live term and of the issue permission and does
  not lengthen the late paths (not yet confirmed by a synthesis run). The multiplier puts the
  17x17 products after the forwarding mux in X and two carry-save layers plus three parallel
  32-bit adders in M. W: the LSU response status drives commit, the register write enable and
  the flush; ``lsu_commit`` takes only the response's valid and next flags (flops of the LSU)
  and the W hart's event terms, not its status; load data goes to the register file and the D
  write-through mux. The W write-through into D (LSU data, then a mux into the D/X flop) and
  ``lsu_commit`` into the LSU's W-stage enables are the paths to watch in synthesis (not yet
  confirmed by a synthesis run). The register-file injection adds one XOR on the write codeword;
  its mask comes from the injection control and the done flop, not from the late write enable.
  The late write enable ends in the register file's done flop (one AND gate); ``rf_inj_done_o``
  leaves from that flop, so no path runs from the W stage into the EMU's injection register.
  ``resv_clear_o`` is registered.
* TCM response slot: the prediction (``tcm_slot``) is the forwarded rs1 value's upper bits
  (``[31:21]`` zero) from the X-stage forwarding mux, not from the adder; it masks the issue
  permission of every hart and the completion injection in the same cycle. The W hold comes from
  ``lsu_rsp_next_i`` (an LSU flop): it keeps the W register (M is empty behind it, asserted) and
  blocks the hold's dependants at D for one cycle (write-through from the next cycle on).

Verification status
-------------------

Run by the designer (scratch testbench, not part of the test suite): a model front end (two
entries per hart, one instruction per cycle, no prediction, honours both redirects) and a model
LSU (DONE at W or PARKED at random, PARKED for AMO/LR/SC/FENCE/FENCE.I and a device region,
FAULT for a fault region, random ``lsu_req_ready``, completions after 2 to 12 cycles) running a
self-checking RV32IMAC program on 1, 2, 3 and 4 harts (server-main) and 1 and 2 harts
(bringup-min): ALU and forwarding, loops, JAL/JALR, byte/half/word loads and stores, load-use,
MUL/MULH/MULHSU/MULHU, DIV/DIVU/REM/REMU with zero divisor and overflow and four harts
contending for the divider, CSR read/set/clear, minstret, ECALL, illegal instruction, misaligned
load, write to a read-only CSR, load access fault, AMOADD, LR/SC, device load and store, FENCE,
FENCE.I, WFI wake-up with interrupts masked, and a taken software interrupt. All passed. A
straight-line ALU block with back-to-back dependencies retires at IPC 1.0 on one hart (1200
instructions in 1200 cycles) and 1.0 aggregate on four harts.

Quiesce and restart are run by the compute-core unit test ``cmp_directed`` (pipeline inside
``idscp_cmp_core`` with the real front end and load-store unit, every retire record compared with
the reference model, which restarts with the hart): restarts of quiesced harts (divider contention,
parity stop); restarts of a hart parked on a cacheable miss whose fill the memory holds for 600
cycles and of a hart parked on a device load held for 400 cycles, while the other harts run; a
restart of a hart parked on a held miss of a line while another hart loads, in a loop, every word
of a line of the same D-cache set (before, during and after the held fill's write); a restart
forced by the quiesce timeout (200 cycles) on a hart parked on a device load held for 1500
cycles; and 106 restarts with quiesce timeouts of 1 and 3 cycles at every point of a loop with a
divide, a store and a device load held for 200 cycles. Each restart program first checks the reset
registers and CSRs. In this revision (the load-store unit cancels the parked request on the
restart pulse, the pipeline no longer waits for a completion), ``make test TESTS=cmp`` (seed 1)
passes in both configurations; in the last phase of ``cmp_directed`` server-main forced 64 of the
restarts (8 with the load parked in the current epoch, 6 parked in the older epoch, 14 with the
divide not retired), bringup-min 77 (9, 9, 21). The statements of the previous revision about
pipelines that fail these phases (a pipeline that takes a restart only when quiesced, or does not
kill the instruction in W or the divide) were not repeated for this revision. The restart of a
hart whose completion is presented and not accepted in the pulse cycle (a divider completion in
that cycle) is not reached on purpose by any test. Dropping, rather than injecting, a completion
of an older epoch that the load-store unit still presents is not observable by these tests:
either outcome agrees with the model.

The compute-core bench checks in every ``cmp`` test that ``resv_clear_o[h]`` pulses exactly in the
cycles in which a trap record of hart h is presented on ``retire_o`` (the scoreboard checks every
trap record against the model). ``cmp_directed`` arms the register-file injection control
(parity bit 32 of hart 1) and checks the done pulse (exactly in the cycle of the retire record of
the hart's first register write after the arming, none of its register-writing records before
it; it fails in server-main on the earlier design, whose done pulse came in the write cycle), the
parity stop and the error event; data-bit flips and the two-bit form are not run.

TCM response slot (this revision): ``cmp_directed``, ``cmp_random`` and ``cmp_ipc`` pass in both
configurations and the top-level tests with data in the DTCM (``top_ipc``, ``top_ipc4``,
``top_boot``) compare every retire record with the reference model and Spike. A TCM load predicted
and answered through the slot, a fault of such a load (poison), and an interrupt or restart in
its hold cycle are not reached on purpose by a directed test.

Bit manipulation (this revision), run by the designer outside the test suite: the decoder (with
and without ``zb_ext``), ``idscp_cp_bitmanip`` and ``idscp_cp_mul`` were driven with 2,182
instruction words and operands whose results Spike (``--isa`` with the extensions) computed:
every instruction of the table and MUL, MULH, MULHSU, MULHU 60 times each on random and edge
operands (0, 1, -1, 0x8000_0000, 0x7FFF_FFFF, single bits and their complements, 0xFFFF and
0xFFFF_0000), and 22 encodings beside them (``pack``, ``brev8``, ``zip``, ``unzip``, ``xperm4``,
``xperm8``, the RV64 ``rev8``, immediate forms with bit 25 set, ``add.uw``, unassigned funct3 and
rs2 values): every result and every illegal verdict agrees, and without ``zb_ext`` every Zb
encoding decodes as illegal. An earlier version of the multiplier formed MULH and MULHSU
unsigned with ``zb_ext`` (an unsigned operand of the carry-less select); the compute-core and
top-level tests of the bit-manipulation extensions found it. Bring-up: the pipeline in
bringup-min (``idscp_cp_top`` with ``CfgBringupMin``) was proved sequentially equivalent by Yosys
(``equiv_make``, ``equiv_simple``, ``equiv_induct``: 23,203 equivalence points, all proven) to the
pipeline without the extensions with only the new decoded fields added to its types; its Yosys
synthesis (``synth -flatten``, generic cells) has 5,010 flops, as before, and 38,262 cells
against 37,907 for the pipeline without the extensions and 37,876 for that pipeline with only
the new fields (the same logic: the difference is the structure that synthesis picks). Cost in
server-main (the same synthesis of ``idscp_cp_top``, four harts): 64,598 cells and 8,351 flops
with the extensions against 61,377 cells and 8,337 flops with ``zb_ext`` cleared. Not run:
a synthesis timing run of the X stage and of the multiplier with the extensions.

Not run yet: debug halt, resume, single step, abstract access and triggers; predicted-taken
front-end input (mispredict updates for predicted branches); backpressure on ``lsu_cpl``.

Issue from the heads' predecode (the equivalence proof and the tests of this revision are in
the compute-core front end chapter, section Verification status). ``make synth
SYNTH_TOP=idscp_cp_top``, run on this change before the merge of the recovery unit's timing
changes (registered kill, hold and commit point) and not run again since (server-main with the
recovery unit, the redundant-thread mode and the performance monitors; slow corner, before
placement, ports at 30 % of the period): 290,065 cells, 36,886 flops. The pipeline's part of
the fetch-buffer loop, from the head input ``insn_i`` (its predecoded fields) through the hazard
compare and the arbiter to ``insn_pop_o``, has 725.97 ps of slack; from ``insn_i`` to any
endpoint 565.52 ps. The unit's worst slack, -670.34 ps (-62.55 ps register to register), and
every endpoint under 0 ps are paths from the input ``rc_ctrl_i`` or inside the recovery unit (its
held-store queue), into the performance monitors, the register files and the pipeline's outputs
``insn_pop_o``, ``lsu_flush_o`` and ``lsu_commit_o``: the fetch-buffer loop is not among the
worst groups.
