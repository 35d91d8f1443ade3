Test plan
=========

This plan maps each unit's features to the tests that exercise them and to the cover points
that show they were reached. Expected values come from the transaction-level reference model
(``dv/ref``) or from an independent implementation, never from the design. Every test runs on
fixed seeds, with assertions on, in each configuration listed in its ``configs`` file, and ends
with ``TEST PASSED`` as its last line or ``TEST FAILED: <reason>`` and a non-zero exit.

.. contents::
   :local:

Reference model (dv/ref)
------------------------

Instruction-set model ``idscp_ref_hart`` (control core: RV32E, M, C, Zicsr, Zifencei, M and U
modes, 4 PMP regions; compute hart: RV32I, M, A, C, M mode), memory map ``idscp_ref_mem`` and the
assembler ``idscp_rv_asm``. Self-test ``dv/unit/ref_iss`` runs hand-assembled programs on the
model alone and checks values worked out by hand or by independent code. The bit-manipulation
instructions of the compute harts (``idscp_ref_zb``) have their own self-test, ``ref_zb``
(section Bit manipulation on the compute harts).

.. list-table::
   :header-rows: 1

   * - Feature
     - Test (ref_iss)
     - Check
   * - RV32I ALU, shifts, compares, LUI/AUIPC, x0
     - ``test_alu``
     - hand-computed register values
   * - M extension, division by zero and overflow
     - ``test_muldiv``
     - 23 corner cases from the M-extension rules of the unprivileged specification
   * - Loads and stores of every size and sign; misaligned and map faults
     - ``test_ldst``
     - values, trap PC and cause 4, 6, 5
   * - RV32C (every instruction), 32-bit code at 2-byte offsets
     - ``test_rvc``
     - register values, no trap
   * - Reserved and unsupported encodings, RV32E registers, CSR legality
     - ``test_illegal``
     - 34 encodings each trap with cause 2 at its PC; mtval of the last one
   * - Zicsr read/set/clear, WARL fields, minstret rules
     - ``test_csr``
     - register values
   * - ECALL from M and U, MRET to U, privilege checks, mcounteren
     - ``test_priv``
     - trap sequence (PC, cause)
   * - PMP TOR, NA4, NAPOT, lock, MPRV
     - ``test_pmp``
     - trap sequence, locked registers unchanged
   * - Interrupt priority, direct and vectored mtvec, MIE masking
     - ``test_irq``
     - cause, target PC, mstatus
   * - Instruction access faults (DTCM, hole, injected error)
     - ``test_fetch``
     - cause 1, mtval
   * - Program-level check
     - ``test_crc32``
     - CRC32 of two strings by RV32EC code versus a table-driven SV function and the published
       check value 0xCBF43926
   * - Compute hart: x16..x31, A extension (AMO, LR/SC), misa, mhartid
     - ``test_cmp``
     - register and memory values

The self-test was checked for sensitivity by five one-line faults in the model (division by
zero, RVC shift reserved bit, NAPOT match, MPP on trap entry, load sign extension): each made it
fail.

Control core (idscp_cc_core)
----------------------------

Testbench ``dv/unit/cc`` (top ``tb_cc``), run by ``dv/unit/cc_directed``, ``dv/unit/cc_random``,
``dv/unit/cc_upset`` and ``dv/unit/cc_replay`` in server-main and bringup-min, and by
``dv/unit/cc_replay_random``, ``dv/unit/cc_replay_poison`` and ``dv/unit/cc_replay_redirect``
(compared with Spike, server-main only: their programs start at ITCM offset 0x2000, since
Spike's debug module and boot ROM occupy 0x0 to 0x1FFF, past the bring-up ITCM of 4 KB).
Responders: ITCM
fetch and data TCM ports (random grant, fixed 2-cycle response, error and poison by address, the
raw copy one cycle after the grant: equal to the response data, with one bit flipped and the
syndrome flag set in a knob's address range, two bits flipped and the flag set for a poisoned
answer, none for an error answer; as further modes, random single-bit errors on a share of the
reads, optionally at least a given number of cycles apart: a data bit of the enabled word (a
DTCM word in both halves of the copy; lane 0, lane 1 or both of a fetch row), a check bit (raw
word right, flag set), or for a data access to the ITCM a bit of the lane it does not enable
(no flag), with random raw data on writes and on answers without a raw copy; a double-bit mode
in which every read of an error range is answered with poison and a raw copy equal to the
stored data XOR a mask, fetch and load alike, with a range kept as error answers; and a log of
every grant), external fetch and data
memory ports (random acceptance and latency, in-order responses, error by address; each request
must carry the port's source, hart, epoch and tag 0, and the instruction bit on the fetch port
only), shared and
private register-bus ports (one outstanding request, random latency, error by address), an
interrupt driver and a retire monitor. The scoreboard steps the reference model on every retire
record and compares PC, instruction, trap and cause, register write, memory address, byte
enables and store data; at the end of each program the design's memory image is compared with
the model's. Interrupts: the model receives the lines that were stable when the design reports
an interrupt and must take the same one; an enabled stable interrupt not taken within eight
retirements is an error. Each program prints cycles, retired instructions and cycles per
instruction per class (ALU, branch, jump, load, store, mul, div, CSR, system, exception,
interrupt).

Comparison with Spike (``cc_replay_random``, ``cc_replay_poison``, ``cc_replay_redirect``): the
test writes each program's initial image as an assembly file with a linker script, builds the
ELF with the RISC-V GCC and runs Spike on it (M mode, RV32EMC with Zicsr and Zifencei,
``--log-commits``) from the simulation; a missing tool, a failing build or run or an unreadable
log fails the program (check ``spike_run``). Spike's memory is the 4 KB pages the image touches,
less the pages given as holes: the tests' uncorrectable TCM pages are holes, so Spike takes the
access fault the chapter gives the design. A second retire monitor feeds a scoreboard that
compares every record with Spike's next entry (pc, instruction, register number and value,
memory address, load or store, store data under the byte enables); an exception record consumes
no entry (Spike logs no trapping instruction) and an interrupt opens a window, up to and
including the next MRET, that is not compared (the programs' interrupt vectors are an MRET:
Spike takes no interrupt); the comparison ends at the program's end (check ``spike``). The
reference model's scoreboard and the final image comparison run as in the other tests. Port
checks: every write granted on the data TCM port is, in order, a retired TCM store with its
address, byte enables and data (check ``store_port``), and no fetch is granted in a program's
forbidden ranges, blocks that only a branch or JALR evaluated with an uncorrected raw value would
reach (check ``spec_fetch``). The programs' frame: code from ITCM offset 0x2000, a vectored trap
table (exceptions to a handler that resumes behind the trapping instruction, or at x1 after an
instruction access fault; x13 and x14 take mtval and mcause and so are compared with Spike's),
every register written before use, no counter read, and a store to tohost at the end.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test / program
     - Cover point
   * - ALU, immediates, dependencies back to back
     - cc_directed ``alu``, ``alu_ext_code``
     - class ALU retired from ITCM and from external memory
   * - Branches (all conditions, signed/unsigned corners), JAL/JALR/C.JALR, loops
     - ``branches``, ``branches_ext_code``
     - taken and not-taken of each condition
   * - Loads and stores of every size to DTCM, ITCM, external, shared and private registers
     - ``ldst_dtcm``, ``ldst_itcm``, ``ldst_ext``, ``ldst_shared_reg``, ``ldst_private_reg``
     - one program per port; load-use and store-load pairs
   * - Compressed instructions, 32-bit instructions straddling blocks, C.EBREAK
     - ``rvc``, ``rvc_ext_code``
     - compressed retire count
   * - Multiply and divide, division by zero and overflow, dependent chains
     - ``muldiv``
     - classes MUL and DIV
   * - CSRs: read/set/clear, read-only, WARL, counters, nonexistent, debug-only
     - ``csr``
     - illegal CSR accesses trapped
   * - ECALL, MRET, U mode, U-mode counters and WFI
     - ``ecall_mret_umode``
     - cause 8 and 11
   * - Illegal instructions (45 encodings including RV32E registers and reserved RVC)
     - ``illegal``
     - cause 2 with mtval
   * - Misaligned accesses, address-map faults on load, store, fetch
     - ``misaligned_and_map``
     - causes 1, 4, 5, 6, 7
   * - PMP TOR, NA4, NAPOT, locked entry, MPRV, U-mode fetch
     - ``pmp``
     - causes 1, 5, 7 from PMP
   * - Interrupts: msip, mtip, meip, local 16..31, priority, direct and vectored, WFI wake with
       and without MIE
     - ``irq_direct``, ``irq_vectored``
     - every interrupt cause taken
   * - Error and poison responses on every port, store errors, fetch errors
     - ``mem_errors``
     - access faults from responses
   * - FENCE.I after a store to the ITCM
     - ``fence_i``
     - patched instruction executed
   * - Program from ITCM and from external memory
     - ``crc32_itcm``, ``crc32_ext``
     - CPI of a loop
   * - All of the above under back-pressure and random latency
     - every program again with the suffix ``_bp``
     - ready low and latency above 1 on each port
   * - Random RV32EMC programs (forward branches, bounded loops, loads/stores, CSR, RVC),
       code in ITCM or external memory, data in DTCM, external memory or ITCM, random traffic,
       random interrupts
     - cc_random ``random0`` .. ``random11``
     - per-class CPI
   * - Reset in the middle of execution, then a clean rerun
     - cc_random ``random1`` and ``random1_rerun``
     - reset with requests outstanding
   * - Single-event upsets in every triplicated register: results unchanged, voter count equals
       injections
     - cc_upset ``upset_random``, ``upset_crc32``
     - injections per register table entry
   * - Raw TCM word used speculatively and replayed: TCM loads of every size with their
       consumer (ALU, store data, store and load address, branch, multiply, JALR target) at the
       first, second and third position behind them and back-to-back loads, raw bit flipped in
       both lanes (6 bit positions), also with random back-pressure; fetch blocks of two
       directed programs all flipped (6 bit positions); a poisoned load followed at once by a
       store of its value, a dependent ALU instruction and a load through it (rd keeps its old
       value, nothing derived from the raw word stored); every record against the model, which
       sees no error
     - cc_replay ``replay_load_bit*``, ``replay_load_random``, ``replay_fetch_*``,
       ``replay_poison``
     - replays per program (printed)
   * - Replay cost: 16 load + dependent add pairs and a 64-instruction ALU block with and
       without flips, at most 3 extra cycles per replayed load or fetch block (chapter bound)
     - cc_replay ``replay_cost_load_*``, ``replay_cost_alu_*``
     - extra cycles printed
   * - Debug halt requests at irregular points of six TCM programs, and 20 cycles after every
       resume in the multiply/divide program (shorter than one multiply or divide): latency
       (at most 4 cycles, at most 35 right after a multiply/divide), cause, dpc against the
       model (abstract CSR read with the command driven only during ``acc_valid``:
       ``acc_done`` two cycles after ``acc_valid`` and not one), no retire record while
       halted, the program completes
     - cc_directed ``*_halt``, ``muldiv_halt20``
     - halts right after a multiply/divide (printed)
   * - Random single-bit raw-word errors of every kind on fetch and load (a data bit, a check bit,
       the other lane of an ITCM data access), random RV32EMC programs with a fifth of their
       items a TCM load and a consumer after zero, one or two instructions (ALU, multiply, store
       data, branch, mscratch write, load or store through a loaded pointer, loaded base, JALR
       through a loaded code pointer), loops, forward jumps, FENCE.I, ECALL, EBREAK, data in the
       DTCM or the ITCM; each program without errors, with isolated errors (one read in four, at
       least 60 cycles apart, ideal responders) and with dense errors (one read in three) under
       back-pressure, random latency and, in every fourth program, random interrupts; every
       record against Spike and the model. Replay cost: in the isolated run each record retires
       at most 3 cycles later per error granted since the last record before it than in the run
       without errors, and no record is later before the first error (check ``cost``). Replay
       counts: errors granted per kind, retired loads that read a flagged word, flagged fetch
       blocks with retired instructions; none at all fails (check ``replays``)
     - cc_replay_random ``rnd<i>_clean``, ``rnd<i>_isolated``, ``rnd<i>_dense_bp`` (i = 0..7)
     - counts and worst replay cost (printed)
   * - Uncorrectable raw words (two bits flipped, flag set, poison at g + 2) on early loads: word,
       halfword, byte and compressed loads of poisoned DTCM words (both halves of a doubleword)
       and of poisoned ITCM words, each followed at the first, second and third position by an
       ALU instruction, a multiply, a store of the value, a store and a load through it (its raw
       copy points to another page), a branch on it (the raw value's target is a forbidden
       block), a JALR through it (the raw target lies in a forbidden page) and a CSR write of it
       (read back); loads whose base is their destination; loads answered with an error and no
       raw copy. Poisoned code pages entered sequentially, behind a DIV, through a 32-bit
       instruction straddling into the page (mtval pc + 2), behind a replayed load, and as the
       target of a JALR (offsets 0, 4, 2 of a block), a taken forward branch, a JAL and a C.J;
       a taken JALR or JAL in the last block before a poisoned page (the dropped block must not
       fault). Load access fault and instruction access fault as in Spike (pages that are holes
       in Spike's memory), the exceptions taken equal to the planned ones (check ``faults``),
       data-port writes and forbidden fetches checked; ideal responders and back-pressure
     - cc_replay_poison ``poison_loads``, ``poison_fetch``, each again with ``_bp``
     - exceptions per program, reads at raw-derived pointer addresses (printed)
   * - Replays meeting every redirect source: loads with a single-bit raw error one, two and
       three instructions before, right behind and at the target of a taken forward branch, a
       taken and a not-taken backward branch, a JAL, a C.J, a JALR, an ECALL with its MRET, an
       mscratch write and a FENCE.I; a branch comparing a flipped load with its correct value
       and a JALR through a flipped code pointer (forbidden targets); a local interrupt and a
       debug halt request raised 0 to 7 cycles after the instruction before a replayed load
       (interrupts taken equal to those raised, check ``irqs``; halt within 5 cycles of the
       request with ideal responders, a TCM access in flight plus a replay, cause, dpc equal to
       the model's next pc and to the first record after the resume, no record while halted,
       check ``halt``); each program with every data word flipped (bit 12), every fetch block
       flipped (bit 12) and random errors on half of the reads, and the interrupt and halt
       programs also with every data word uncorrectable (each load faults in its replay; the
       page is a hole in Spike's memory), ideal responders and back-pressure
     - cc_replay_redirect ``redirect_ctl_*``, ``redirect_irq_*``, ``redirect_dbg_*`` (variants
       ``data``, ``fetch``, ``random``, ``poison`` (not for ``ctl``), each with ``_bp``)
     - halts and worst halt latency (printed)
   * - Every redirect source with the fetch queue empty (the redirecting instruction is the first
       at a JAL target), half full (behind a TCM load and its use after a JAL target), full
       behind a DIV (branches comparing its result) and full behind four TCM loads each used by
       the next instruction: JAL, backward branch taken and not taken, forward branch taken and
       not taken, JALR, and their compressed forms (C.J, C.JAL, C.BEQZ, C.BNEZ, C.JR, C.JALR),
       from the ITCM and from external memory, and JALR from ITCM code to external code and
       back;
       illegal instruction, ECALL, load access fault from a locked PMP entry (the early read of
       the denied word never reaches the register), an mtvec write followed by an ECALL (taken
       to the new vector), MRET; FENCE.I after a store that replaces the next instruction (the
       new one executes); a PMP write that denies the fetch of the next instruction (cause 1 at
       that pc); a local interrupt raised at six delays around a JAL per state; debug halts at
       six delays per state, resumed at the halted pc or at a dpc written through the abstract
       access (halt within 40 cycles, cause, dpc against the model). Data words that redirect
       or trap lie behind every taken redirect; targets at block offsets 0, 2, 4 and 6. The
       exceptions and interrupts taken must be the planned ones. A third pass runs the control
       and trap programs with a single-bit error in the raw word of every load of their data
       area (replays under each queue state, ``_flip``), the trap, fetch and control programs with
       a fetch port that grants one cycle in five and the same raw-word errors (``_slow``: the
       queue drains), and the fetch and control programs with one fetch grant in twenty
       (``_starved``)
     - cc_redirect ``redirect_ctl``, ``redirect_rvc``, ``redirect_ctl_ext``,
       ``redirect_rvc_ext``, ``redirect_ports``, ``redirect_trap``, ``redirect_fetch``,
       ``redirect_irq``, ``redirect_dbg``, each again with ``_bp``; ``redirect_ctl_flip``,
       ``redirect_trap_flip``, ``redirect_trap_slow``, ``redirect_fetch_slow``,
       ``redirect_ctl_slow``, ``redirect_fetch_starved``, ``redirect_ctl_starved``
     - halts and dpc writes (printed); cover properties ``Cov<source><state>`` of
       ``idscp_cc_core``: each redirect source (JAL, backward branch, forward branch, JALR,
       trap, interrupt, MRET, FENCE.I, CSR write, debug resume, load replay) with the fetch
       queue empty, half full (entries allocated, room for another block) and full (no room: two
       blocks of ITCM code, four of external code) in the redirect's cycle, counted in
       ``coverage.dat`` (``make coverage``); a resume is asserted to meet an empty queue
       (``ResumeQueueEmpty``)
   * - Cycle figures of the chapter's performance table from the retire interface (cycles
       between retirements in a stream of 16): TCM load and dependent add, independent TCM loads,
       taken forward and backward branch, JAL, JALR, MUL, DIV, and the load pair and JAL with a
       single-bit raw-word error in every load and every fetch block (replays); each printed as
       ``cc_directed: <name> <cycles> (chapter <value>, aim <aim>)`` and checked equal to the
       chapter's value of the present design (check ``cycle_table``); the aims of the pipeline
       redesign are printed, not checked
     - cc_directed ``cycles_*``
     - every figure equal to the chapter's

Not yet covered: debug access port beyond halt, resume, the dpc read and the dpc write of
``cc_redirect`` (step, other abstract writes, triggers) and ``err_o`` event checking beyond the
voter count. The unit tests other than ``cc_replay_random``, ``cc_replay_poison`` and
``cc_replay_redirect`` compare with the reference model (``dv/ref``) only; those three compare
with Spike as well, in server-main only. The replay itself is not observable at the core's
ports: the tests see its results (records, stores, fetches) and its cycles, and count the
flagged words that reached a retired instruction, not the replays. The queue states are set by
the code as described; the bench itself does not check the queue's occupancy: the core's cover
properties count it at every redirect (coverage data, not a pass/fail check). TCM errors under the
control core need the real TCM and EMU: ``top_cc_ecc`` (top-level tests).

Results
~~~~~~~

Runs of this revision (seed 1, both configurations; ``mut_cc`` bringup-min): ``make test
TESTS="cc_directed cc_random cc_upset cc_redirect cc_replay mut_cc"``: 11 of 11 pass.

* ``cc_directed``: 95 of 95 programs in each configuration (85 and the 10 cycle programs); cycle
  figures (both configurations the same), each equal to the chapter's value: TCM load and
  dependent add 3.00 (aim 3), independent TCM loads 1.00 (aim 1), taken forward branch 4.00
  (aim 4), taken backward branch 3.00 (aim 4), JAL 3.00 (aim 3), JALR 4.00 (aim 4), MUL 10.00
  (aim 10), DIV 34.00 (aim 35), the load pair with a single-bit raw-word error in every load
  4.00 (aim 6), JAL with one in every fetch block 5.00 (aim 6).
* ``cc_redirect``: 25 of 25 programs in each configuration; per run 16 exceptions in each ``redirect_trap*`` program, 4 in
  each ``redirect_fetch*`` program and 24 interrupts in ``redirect_irq``, and 48 debug halts over
  both runs of ``redirect_dbg``, 24 of them resumed at a new dpc. Cover properties reached
  (both configurations summed): all 31 (ten sources with the queue empty, half full and full,
  6 to 1,056 hits per bin, and the resume with the queue empty; ``ResumeQueueEmpty`` held).
  Before the fault-bit fix of this revision the ``redirect_fetch`` programs failed (first step
  of this revision: the instruction behind a PMP write that denies the upper granule of its
  block executed, the queue entry's granule fault bits being swapped).
* Mutation rows of ``rtl/ctrl_core`` (``dv/mutants/mutants.tsv`` m11, m16, m17, m22, m24, each
  run with ``dv/mutants/run_mutants.py run <id>`` after its named test passed on this
  revision): 5 of 5 killed.
* The interrupt rule (no interrupt taken on a multiply/divide in writeback, checked by the
  scoreboard in every program): on the revision before it, ``cc_random`` (server-main) fails 4
  of its 12 programs with 54 such interrupts.
* ``cc_replay``: 24 of 24 programs in each configuration; 16 load + use pairs take 64 cycles
  against 48 without the flips, the 64-instruction ALU block 64 cycles with and without its 84
  flipped fetch words. ``cc_upset``: 265 and 676 upsets, each counted once.
* Top-level tests of this revision: ``make test TESTS="top_ctq top_emu top_fp_wait top_ctq_full
  top_rand_cc top_dbg top_dbg_muldiv top_boot top_cc_ecc top_seu_ctrl"``: 16 of 16 pass
  (``top_ctq`` worst of 16 placements 190 cycles).
* Tests compared with Spike (``make test TESTS="cc_replay_random cc_replay_poison
  cc_replay_redirect"``, server-main, seed 1): all pass. ``cc_replay_random``: 24 of 24 runs
  (8 programs, each without errors, with isolated errors and with dense errors under
  back-pressure); 2,581 raw errors granted (2,306 data bit, 275 check bit, 56 in the other
  lane of an ITCM data access); 320 retired loads read a flagged word, 56 a word with an
  other-lane error, 1,036 flagged fetch blocks had retired instructions; the worst cost of
  one isolated replay is 2 cycles over 181 windows (bound 3). ``cc_replay_poison``: 4 of 4
  programs, 38 load access faults per load program and 10 instruction access faults per fetch
  program, as planned; no data read at an address only a raw pointer copy gives.
  ``cc_replay_redirect``: 22 of 22 programs; 16 interrupts taken per interrupt program as
  raised; 128 debug halts, the worst latency with ideal responders 4 cycles (bound 5).
* Planted bugs (one-line faults in a copy of the RTL outside the repository, server-main; each
  run against ``cc_replay_random``, ``cc_replay_poison``, ``cc_replay_redirect`` and the older
  ``cc_replay``): of 18, the three new tests together fail on 17; ``cc_replay`` alone on 12.
  Caught only by the new tests: an error answer without a raw copy taken as a correct raw word
  (``idscp_cc_lsu``, ``raw_syn_o``; ``cc_replay_poison``), a replayed unsigned sub-word load
  sign-extended (``idscp_cc_wb_mem``, ``rep_unsigned``; ``cc_replay_random``), decode not held
  in the replay cycle (``idscp_cc_id``, ``id_fire``; ``cc_replay_random`` and
  ``cc_replay_redirect``), the fix of a pending fetch block without its poison
  (``idscp_cc_fetch_queue``; ``cc_replay_poison``) and a halt with an empty writeback taken
  in the replay cycle (``idscp_cc_wb``, ``idle_halt``; ``cc_replay_redirect``, by the design's
  assertion ``IdleHaltAlone`` in ``redirect_dbg_poison``). Not caught by any: the fix of a
  pending block armed in a redirect cycle (``idscp_cc_fetch_queue``, ``fix_d``), which writes
  only an entry that is written again at its allocation after the redirect (equivalent by
  reading, not proved). Several faults end the run on one of the design's assertions after the
  scoreboards' first mismatch.

Compute core (idscp_cmp_core)
-----------------------------

Testbench classes in ``dv/unit/cmp_common`` (package ``idscp_cmp_tb_pkg``), run by
``dv/unit/cmp_random`` and ``dv/unit/cmp_directed`` (server-main and bringup-min) and
``dv/unit/cmp_ipc`` (server-main). The device under test is ``idscp_cmp_core`` with every port
driven by a responder written from the unit chapters:

* TCM fetch and data ports: random grant, response exactly two cycles after the grant, never
  back-pressured; reads, byte-enabled writes, AMOs, LR/SC with one reservation per hart (cleared
  by any write to the word, by the hart's SC and by a restart), error answers for addresses past
  the TCMs, data-port writes to the ITCM, writes to the private DTCM window and DTCM fetches;
  error or poison injected by address.
* Memory ports (I-cache refill, D-cache fill, store buffer, uncached): random acceptance, in-order
  responses 1..30 cycles after acceptance, 4-beat wrapping refills critical doubleword first with
  random idle cycles between beats, writes performed when acknowledged; error and poison by
  address; a request to a segment closed to the compute harts or a refill of a non-cacheable
  segment is an error.
* Register segment and fast page: small register file, random acceptance and latency.
* Run control per the run-control interface (harts held after reset; restart: epoch bump with
  quiesce request, restart pulse when quiesced); segment 8 cacheable, segment 9 device, the
  others closed; firewall window at its reset default.

The scoreboard steps one reference hart (``idscp_ref_hart``, RV32IMAC, mhartid = hart id) per
compute hart on every retire record of that hart and compares PC, instruction, trap and cause,
register write and value, memory access, address, byte enables and the enabled bytes of store
data; CSR values the model cannot know (cycle, time, mip) are adopted. An interrupt reported by
the design is injected into the model at that boundary, which must take the same one. Address-map
facts the model does not hold (closed segments, the private window, injected faults) are entered
as its fault ranges; AMO, LR and SC outside the DTCM are expected to fault with cause 7. Harts use
disjoint data areas so each model is independent; at the end of every phase the memory image is
compared with the models' image and unexpected error events fail the test.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test / phase
     - Cover point
   * - Random RV32IMAC streams (ALU, RVC, loads/stores of every width to DTCM, external, device,
       register segment and fast page, ITCM loads, mul/div, CSR reads, FENCE, forward branches,
       loops, calls), 1, 2 and 4 harts, code in ITCM and external memory, back-pressure and
       latency on every port
     - cmp_random (five phases server-main, three bringup-min)
     - per-hart retired count, cycles and IPC printed per phase
   * - Forwarding at every distance, load-use from DTCM, ITCM and external memory, multiply
       chains, divide results used at once, divide by zero and overflow
     - cmp_directed ``dependencies``
     - every record compared
   * - Mispredicts on one hart while others run (no lost or repeated instruction)
     - cmp_directed ``branchy`` with other harts running
     - data-dependent branch outcomes
   * - Return stack overflow and repair
     - cmp_directed ``deep_calls`` (depth 7 and 6 > 4 entries)
     - returns after overflow
   * - RVC and 32-bit instructions straddling 8-byte fetch blocks, as loop targets
     - cmp_directed ``rvc_straddle``
     - straddling instructions retired
   * - Misaligned loads, stores, AMO, LR, SC
     - cmp_directed ``misaligned``
     - causes 4 and 6
   * - Access faults: closed segment (load, store, fetch), private segment, store to ITCM,
       store to the private DTCM window, error and poison fills, poisoned DTCM word, AMO and LR
       outside the DTCM, fetch of a faulting external line
     - cmp_directed ``access_faults``
     - causes 1, 5, 7; 20 traps per hart
   * - WFI wake with MIE = 0, one interrupt kind per hart (meip, mtip, msip, local 16)
     - cmp_directed ``irq_wait``
     - exactly one interrupt per hart with its cause
   * - Divider contention between harts and restart of one hart while dividing
     - cmp_directed ``div_loop`` with ``restart_hart``
     - restarted hart runs from its restart PC with reset registers
   * - Restart of harts parked on a held cacheable miss (600 cycles) and a held device load (400
       cycles) while the other harts run
     - cmp_directed phase "restart of harts parked on a held miss and a held device load"
     - both restart at their restart PC with x1..x31 and the restart-reset CSRs zero; the other
       harts keep retiring
   * - Restart of a hart parked on a device load held 1500 cycles, quiesce timeout 200 (the load
       of the earlier epoch is not waited for: quiesced before the timeout), and 106 restarts
       with timeouts of 1 and 3 cycles at every point of a loop with a divide, a store and a held
       device load
     - cmp_directed phases "restart of a hart parked on a device load held past the quiesce
       timeout" and "forced restarts at every point of a loop"
     - restarted hart against the restarted reference model; the old response dropped
   * - Register-file parity error via ``rf_inject_i``: done pulse in the cycle of the retire
       record of the write that took the flip (the cycle after that write), stop before commit,
       error event with hart, PC and register, status not running, restart clears it. With
       ``Cfg.recovery`` the stop happens only on a hart with checkpointing disabled (recovery
       unit chapter): the bench, through the compute-core register block port, reads RCV_ENABLE
       (reset: bits 1..N) and clears bit 1 before the start; RCV_STATUS shows hart 1 inactive and
       the others active; RCV_ENABLE is set again before the restart, after which hart 1 is
       active. The rollback of a hart with checkpointing active is tested by ``top_rcv_parity``
     - cmp_directed ``parity_loop``
     - one ``ERR_SRC_CMP_RF`` event
   * - FENCE after stores; FENCE.I after rewriting external code
     - cmp_directed ``fences``
     - patched instruction executed
   * - IPC on the CRC32 loop (one hart 0.55, four harts 0.85 aggregate)
     - cmp_ipc
     - ``IPC 1-hart`` and ``IPC 4-hart`` printed and compared with the targets

Not covered yet: debug halt, step, abstract access and triggers; store write errors and the
bus-error interrupt; I-cache and D-cache parity/ECC injection; AMO/LR/SC contention between
harts; reset under traffic; quiesce with outstanding refills of another hart's set.

Top level (idscp_top)
---------------------

Environment ``dv/top`` (harness ``tb_top``, package ``idscp_top_tb_pkg``) with the agents of
``dv/agents`` (package ``idscp_agents_pkg``). Each test is a folder ``dv/unit/top_<name>/``
holding its test class; the bench ``dv/top/tb_top_tests.sv`` compiles every test class of
``dv/top/idscp_top_tests.svh`` and runs the one named by ``+test=<name>``, so the complex is
built once per configuration for the whole suite (the folder's ``bench`` file names that bench).
The folder's ``programs`` file names the programs the test loads (built by ``dv/tests/cases/programs.mk``
into ``build/sw/<name>.elf``, ``.hex``, ``.dis`` and, for compute programs compared with Spike,
``.spike.log``).

* Harness: ``idscp_top`` in the configuration of ``IDSCP_TB_CFG``; ``clk_core`` 2.5 ns,
  ``clk_aon`` 10 ns with an unrelated phase; one interface per port group (system, AXI manager,
  AXI subordinate, APB, interrupts, retire records) with protocol assertions (request channels
  hold valid and payload until ready, RREADY/BREADY high, known handshakes, compute retire
  records carry a compute hart id).
* AXI memory agent (manager port): sparse memory loaded from the images; random AR-to-R and
  W-to-B latency per channel; random back-pressure on AR, AW and W; responses of different IDs
  in random order, read data of different IDs interleaved; SLVERR, DECERR and RUSER poison by
  address range; a streaming mode with exactly 20 cycles from the AR handshake to the first R
  beat and no back-pressure. It checks the outstanding limit, WLAST and strobes. Exclusive
  accesses (AMBA AXI protocol specification, section A7.2): an exclusive access monitor per ID
  (an exclusive read records its address and bytes and is answered EXOKAY; the exclusive write of
  that ID to the same address and bytes is performed and answered EXOKAY only if no write of
  another ID and no non-exclusive write reached a monitored byte in between, otherwise OKAY with
  memory unchanged); knobs for a subordinate without exclusive support (OKAY to exclusive reads,
  AxLOCK ignored on writes), for competing writes of another manager between an exclusive read's
  last beat and its write (per address range, a count and an addend), and SLVERR / DECERR ranges
  that answer exclusive accesses only.
* AXI host agent (subordinate port): TCM image loading with INCR bursts of up to 64 beats inside
  4 KB pages, bursts of every type and size with random strobes, register reads and writes,
  BOOT_CTRL.release; random R and B back-pressure.
* APB agent: APB4 requester (``access``, ``write``, ``read``); ``expect_hole_error`` sends random
  transfers to the unassigned addresses of the debug module's map and requires PSLVERR = 1 (with
  ``Cfg.trace`` the trace window's registers are assigned: its holes are the offsets after the
  last trace register).
* Interrupt agent: level requests and edge pulses on ``irq_i`` at picosecond times unrelated to
  either clock.
* Retire scoreboard: every retire record of hart h steps hart h's model (``dv/ref``, one model
  memory shared by all harts, the same images and error ranges as the design's memories) and is
  compared field by field (PC, instruction, trap and cause, destination register and value,
  memory address, byte enables, store data). Values the model cannot know are taken from the
  design and counted: counter and mip CSR reads, loads from register segments and the fast page
  (the programs check these values themselves), and loads of mailbox words written by another
  hart, which must return a value the word held.
* Commit-log comparison: the compute hart's records are also compared, in order, with Spike's
  ``--log-commits`` log of the same ELF (Spike from the PyPI package ``spike``, run by
  ``programs.mk``; boot-ROM records skipped). A missing or empty log, a line that does not parse,
  a trap the log does not show, any field difference, or log records beyond the hart's final
  sleep loop fail the test. Spike models no memory below 0x2000, so compared compute programs
  run from ITCM offset 0x2000 or from external memory at 0x8000_0000.
* AXI scoreboard: ID fields (defined source; hart 0 for control-core sources, a compute hart for
  compute sources), AxCACHE from the programmed segment attributes (cacheable 0b1111, device
  0b0000), AxPROT of every source (instruction bit on I-cache refills and control-core fetches
  only, the non-secure bit never, machine mode on every source but the control core's), line
  refills as 4-beat
  WRAP bursts of 8 bytes, store-buffer writes and uncached loads as single beats, identity
  segment mapping; exclusive accesses (AxLOCK) only to the segments the test marks
  exclusive-capable, from compute sources, single 4-byte beats at aligned addresses, AxCACHE not
  cacheable (AxCACHE[3:2] = 0, section A7.2's rule that the monitoring subordinate must see the
  access), every exclusive write after the last R beat of an exclusive read of its ID with the
  same address, size, length, burst, AxCACHE and AxPROT, with all four strobes, and never after
  an exclusive read answered OKAY; at the end every byte written over AXI (writes that updated
  the memory) was written by a retired store, and the final external memory equals the model's
  for every such byte. The control core's data transactions, in order, are its retired
  external data accesses in program order (the reference model's, those answered with an error
  included; one more transaction when the run ends before its instruction retires): the same
  address, direction and size, a single INCR beat, and AxPROT[0] set exactly when the access's
  effective privilege is M. Its fetch transactions are not paired, and their AxPROT[0] (the
  mode when the block was requested) is not checked.
* Coverage (``idscp_top_cov``; covergroups, built with ``--coverage-user`` by ``make test``,
  bins in ``build/unit/<test>/coverage.dat``; also counted and printed by every test): instruction class per core, compute hart sequence (previous hart x hart), AXI
  responses (channel x OKAY/SLVERR/DECERR/poison, burst type).

Programs (``dv/tests/cases``): ``crt0_cc.S``/``link_cc.ld`` (control core, ITCM 0, data in the
DTCM), ``crt0_cmp.S`` with ``link_cmp_itcm.ld`` (ITCM 0x2000, DTCM data) or ``link_cmp_ext.ld``
(external memory 0x8000_0000), ``idscp_sw.h`` (map, mailbox page at DTCM 0x800: result and
done word per hart, control-core verdict, markers, tohost). ``cc_boot_tcm``/``cc_boot_ext``:
firmware that programs SEG[8] cacheable and compute-enabled and SEG[9] device, reads them back,
writes RESTART_PC[1] and RUN bit 1 through the private segment, waits for hart 1's done word
and checks its result against the CRC32 check value 0xCBF43926 of "123456789". ``crc_tcm``:
bitwise CRC32 from ITCM/DTCM. ``crc_ext``: table-driven CRC32 with table and buffer built in
external memory, cross-checked with the bitwise form. ``crc_ipc``: ``crc_ext`` with eight passes
over 256 bytes and pass markers. ``err_load``: loads from SLVERR, DECERR and poisoned lines, a
device-segment SLVERR word and a store to the ITCM, with a trap handler that records mcause and
mtval.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test (configurations)
     - Check / cover point
   * - Boot hold, TCM loading through the subordinate (INCR), BOOT_CTRL.release, control core
       from the ITCM, segment table and run controller through the private segment, hand-off to
       hart 1, compute code from ITCM and data from DTCM
     - ``top_boot`` (server-main)
     - verdicts, mailbox read back through the subordinate, both retire streams against the
       model, hart 1 against Spike
   * - Subordinate bursts: INCR, WRAP, FIXED, sizes 1/2/4 bytes, unaligned INCR/FIXED starts,
       random strobes, R/B back-pressure
     - ``top_boot``
     - 40 write/read-back pairs against an independent model of the AXI4 burst addressing
   * - APB debug port answers with PSLVERR
     - ``top_boot``, ``top_errors``
     - every transfer PSLVERR = 1, PREADY within 1,000 cycles
   * - Compute code and data from cacheable external memory through the I-cache, D-cache,
       store buffer and AXI manager under random latency, back-pressure, out-of-order and
       interleaved responses
     - ``top_crc_ext`` (server-main, bringup-min)
     - retire streams against model and Spike; AXI ID/AxCACHE/AxPROT/burst form; final
       external memory; cover: WRAP refills, out-of-order responses
   * - Single-hart IPC of the CRC32 loop from cache, target 0.55
     - ``top_ipc`` (server-main)
     - ``IPC 1-hart`` over passes 2..7 (after two warm-up passes); fails below 0.55
   * - AXI SLVERR, DECERR and RUSER poison on compute loads (cacheable and device segments):
       precise load access fault on the hart (cause 5, mtval = address); firewall store to the
       ITCM (cause 7); execution continues after the handler; every compute hart of the
       configuration at once (harts 1..4, bring-up 1 and 2)
     - ``top_errors`` (server-main, bringup-min)
     - trap records against the model with the same error ranges; the program's own mcause and
       mtval checks; five traps on every hart; cover: SLVERR, DECERR, poison responses
   * - Store bus errors: control-core posted register-bus stores answered with an error (two
       blocks and an unassigned window of each segment, a byte store) and compute stores to
       cacheable and device external memory whose AXI write is answered with SLVERR or DECERR,
       on every compute hart
     - ``top_buserr`` (server-main, bringup-min)
     - no trap for the stores; BUSERR bit of the hart, polled and as its interrupt (control core
       mip bit 18, compute mip bit 17), one interrupt per store, cleared by W1C; the control core
       takes none for the compute errors; AXI manager EMU record (source, severity, hart,
       address, syndrome); stored registers and external words unchanged; retire streams
       against the model
   * - Asynchronous interrupt inputs with no hart enabling interrupts: no effect on execution
     - ``top_errors``
     - retire streams unchanged against the model
   * - Reset asserted asynchronously with AXI transactions outstanding, then reload and a clean
       boot and run
     - ``top_reset`` (server-main, bringup-min)
     - second run checked like ``top_crc_ext``; cover: reset with outstanding transactions
   * - Transfers from the first ``clk_core`` edge after the core reset release (AMBA AXI,
       A3.1.2; integration chapter: no wait between the release and the boot load),
       ``boot_hold_i`` = 1, each in its own reset (the power-on release first, then
       ``rst_core_ni`` alone), started right after the edge C that follows the rise of
       ``rst_core_ni`` or 1, 2 or 3 edges later, the rise at three phases of the cycle: an AXI
       subordinate read and write of BOOT_CTRL and of the timer's MTIMECMP_LO[0] (register bus),
       an APB read of the debug module's ID register and an APB write of SB_ADDR (12 cases each);
       an AXI write of an ITCM word with a read of a DTCM word, and a write of a DTCM word with a
       read of an ITCM word (AW, W and AR presented together; the ITCM lane and the DTCM bank
       alternate), 4 cases each (one rise phase per start edge: each waits for the TCM init
       engine); 80 cases. Single beats (ARLEN/AWLEN 0, SIZE 2, WSTRB 0xF); the bench drives the
       pins itself
     - ``top_reset_ports`` (server-main, bringup-min)
     - every valid held until its handshake, within 64 cycles; no handshake and no completed APB
       transfer before edge C+3; every handshake answered once with its effect: one R beat (OKAY,
       RLAST, its RID; BOOT_CTRL 0x2: release 0, boot-hold strap 1; MTIMECMP_LO[0] 0xFFFF_FFFF,
       its reset value; a TCM word 0, written by the init engine) within 64 cycles (a TCM access:
       the init engine's D + 1 cycles plus 64), one B (OKAY, its BID) and the written value read
       back through the subordinate (BOOT_CTRL 0x3); PRDATA 0x1D5C_D000 with PSLVERR 0 (wait
       states allowed), the APB write completed with PSLVERR 0 and SB_ADDR read back through the
       APB port; no further R or B in the next 64 cycles; a cycle watchdog over the run
   * - Four harts on independent CRC32 loops from cache, aggregate IPC target 0.85
     - ``top_ipc4`` (server-main)
     - ``IPC 4-hart`` from the last hart's start of pass 2 to the first hart's end of pass 8;
       fails below 0.85; every hart's stream against the model and Spike (``--hartids=1,2,3,4``),
       each hart's buffer CRC against an independent calculation
   * - Streaming loads at 20-cycle AXI latency, target 4 bytes/cycle
     - ``top_stream`` (server-main)
     - hart 1 alone, harts 1..4, harts 1..3 (hart 4 idle), harts 1..3 while hart 4 makes
       other read traffic (an uncached device load every 64 cycles or as fast as it can, each
       followed by an I-cache refill of cold code; the refills and loads inside the window are
       counted and must cover it); per hart an 8 KB cold buffer (32 unrolled word loads per
       loop) and a 4 KB cold buffer read by a straight-line sequence of word loads (the
       architecture's figure: steady-state window, stall cycles); the AXI agent's fixed mode
       (first beat exactly 20 cycles after the AR handshake, no back-pressure) checked by a
       monitor; a probe reports the D-cache MSHR entries' lives (allocation to free) in the
       window; prints ``STREAM line 4-hart`` and the other rows and ``STREAM target 4.00
       bytes/cycle: met|missed`` (a miss is a known issue, not a failure)
   * - Random instruction programs for each ISA (``dv/tests/gen_rand_prog.py``, fixed seeds):
       compute programs on hart 1 from ITCM and external memory with AMOs, LR/SC, FENCE.I on
       patched code, M-extension corner cases, CSR writes; control-core firmware with traps
       (ECALL, EBREAK, illegal, misaligned), PMP and counter CSRs, alone and with hart 1 running
     - ``top_rand_cmp``, ``top_rand_cc`` (server-main, bringup-min)
     - every run from reset with its own AXI profile (latency, back-pressure, interleaving, all
       out of order); retire streams against the model and Spike; DTCM read back through the
       subordinate against the model
   * - LR.W / SC.W with a trap or a write between them on every compute hart at once, each hart on
       its own DTCM granules (atomics are supported on the DTCM only): nothing between (success);
       ECALL, illegal 32-bit and 16-bit encodings, EBREAK, misaligned load, store and LR, load
       access fault (failure, granule unchanged); a store to the neighbouring word and a load of
       the granule (success); an SC to another word and the SC after it (failure); a word and a
       byte store of the hart, a store of the preceding hart, a word and a byte store of the
       control core to the granule; the hart's software and timer interrupts and a software
       interrupt raised by the control core; an ECALL, then a software interrupt, on half the harts
       while every hart holds a reservation (only those fail)
     - ``top_lrsc`` (server-main, bringup-min)
     - every SC result and granule value (programs ``lrsc_trap_<n>``, ``lrsc_mt_<n>``) read back
       through the subordinate against the rules of the TCM, pipeline and D-cache chapters and
       checked by the program itself; exception and interrupt counts; retire streams against the
       model (its memory clears the reservation of every hart model on a write of any core to
       the word) and, for the synchronous
       traps, against Spike, which drops a reservation on a trap as the specification does (it
       keeps it across a store of the same hart and takes no interrupt: those cases are compared
       with the model only); the hart blocks against the model memory
   * - Each test prints cycles, retired instructions and IPC (per hart and overall)
     - all
     - printed

Corner cases of the customer requirements:

.. list-table::
   :header-rows: 1

   * - Corner case
     - Status
   * - Poison arriving for a load that a mispredict is flushing (no fault, error logged, nothing
       allocated)
     - not yet covered (``top_errors`` covers poison for loads that commit; the flushed case and
       the EMU log need a wrong-path load and the EMU in the build)
   * - A hart restart while its refill is filling a way another hart is hitting
     - ``cmp_directed`` (refill-restart phase, every record against the model) and
       ``dc_restart`` (D-cache bench: the other hart never sees wrong data)
   * - A watchdog kick and a timeout crossing on the same always-on edge
     - ``wdt`` (a kick swept across the stage-1 expiry edge at both clock ratios; the same-edge
       case must occur) and ``top_wdt`` (same-edge cases at the top level, eight at seed 1 in
       each configuration); concurrent
       assertion in ``idscp_wdt_aon``
   * - An abort mid-broadcast after one hart has consumed half the context
     - ``ctq`` (directed phase against the model) and ``top_ctq``
   * - A scrubber write-back colliding with a control-core store to the same word
     - ``tcm`` (four collision cases) and ``top_emu`` (the store's value stands)
   * - Poison arriving for a load that a mispredict is flushing
     - ``dc_inject`` (a killed poisoned DTCM load: no fault, the event still raised; a poisoned
       fill whose load a restart cancels). With this pipeline a flushed load starts no miss, so
       the poison can only arrive for a load answered with commit 0 or cancelled

Not yet covered at the top level: write errors (bus-error interrupt) of the compute harts,
bringup-min runs of the error, context-queue, watchdog and interrupt tests (they are written for
four harts).

Random programs on every compute hart (top_rand_mt)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_rand_mt`` (server-main: harts 1..4, bringup-min: harts 1 and 2) runs three programs
``rand_mt_1..3`` (``gen_rand_prog.py --harts 4``: one random stream per hart, its own DTCM block,
external and device windows, a shared read-only table, code in external memory), each started with
the random control-core firmware ``rand_cc_mt4_*``/``rand_cc_mt2_*`` (``--intc``: random source
priorities and edge modes, software interrupts of the compute harts, its own traps, and external,
timer and software interrupts of its own through a handler that saves the registers it uses; the
control core is compared with the model only). The compute streams trap (each kind once per pass,
then at random): ECALL, EBREAK, illegal encodings (reserved RVC word, custom-0, F opcode, write of a
read-only CSR), misaligned loads, stores, AMOs and LR, loads and stores to a hole, loads from
SLVERR, DECERR and poison ranges (cacheable) and a SLVERR range (device) that the test configures in
the AXI memory and the model, and a jump into a hole (instruction access fault); the handler logs
mcause and mtval and continues. ``rand_mt_2`` and ``rand_mt_3`` also run with interrupts on every
compute hart: external interrupts from the interrupt agent (bursts of level requests and pulses on
random sources, driven through its directed calls so that no line changes in the time step of a
clock edge) through the interrupt controller (the hart enables a random set of sources in its target
block; the handler claims and completes, a claim without a source is counted as spurious), the timer
(the handler moves MTIMECMP ahead) and software interrupts (MSIP, raised by the hart and by the
control core). Each run has its own AXI profile (latency, back-pressure, interleaving, out of
order).

Comparison rules. Every record of every hart is compared with the reference model. An interrupt
record (mcause bit 31) is offered to the hart's model at that boundary only: the model must take the
same interrupt, which it does only if its mie and mstatus.MIE enable it. Spike runs each hart alone,
one process per hart (``--hartids=<h> -p1``; the harts share no written data), with the
interrupt-controller and timer blocks as plain memory. Spike takes the same exceptions (the error
ranges and holes lie outside its memory) but does not log a trapping instruction: an exception
record consumes no Spike entry, and the handler's first instruction is compared with Spike's next
one, so an exception that Spike did not take fails there. Spike takes no interrupt: from an
interrupt record up to and including the handler's MRET the hart is compared with the model only,
and the interrupted instruction is then compared with Spike's next entry. The handler restores every
register and mscratch; with interrupts on, the random stream reads no CSR that an interrupt changes
(mepc, mcause, mtval, mstatus, mie) and writes none. The timer interrupt is enabled by the handler
(Spike's own timer, whose compare register resets to 0, would interrupt Spike at once). LR/SC: Spike
drops a reservation at the end of its 5,000-instruction quantum (also with one hart; Spike has no
option for the quantum) and the design drops it on an interrupt that Spike does not take, so the
generator follows every SC with a store of its data and a constant into its destination register; an
SC whose outcome differs from Spike's for one of these two reasons is counted and the comparison
goes on (the model checks the SC itself). The test ends with the verdicts, mailbox words, the DTCM
blocks of every hart and of the control core read back through the subordinate, and the AXI checks.
Coverage: instruction class per hart, exception cause per hart, interrupt cause per hart
(``cg_hart_insn``, ``cg_exc``, ``cg_irq``). ``rand_cmp_*`` (``top_rand_cmp``) are built with
``--sc-sync`` as well, so their Spike comparison no longer ends at an SC that fails in Spike only.

Results
~~~~~~~

Run on the RTL of this revision by ``make test`` (seed 1, assertions on,
``+verilator+rand+reset+2``): ``top_boot``, ``top_ipc``, ``top_ipc4``, ``top_stream``
(server-main), ``top_crc_ext``, ``top_errors``, ``top_reset``, ``top_rand_cmp``, ``top_rand_cc``
(server-main and bringup-min) pass. ``top_ipc`` measures ``IPC 1-hart 0.767`` (target 0.55),
``top_ipc4`` ``IPC 4-hart 1.000`` (target 0.85); with table and buffer in the DTCM 0.518 (one
hart) and 0.833 (four). ``top_stream`` measures the architecture's figure (four harts, each a
straight-line sequence of word loads over its own cold buffer, steady-state window from the last
hart's first load retire to the first hart's last load retire), with the four MSHRs of the
requirements: 3.995 bytes/cycle (printed 4.00) with 5 stall cycles in a 4,087-cycle window
(target 4: missed, a known issue; all at the second and third lines of the four cold streams);
one hart 3.82; three harts 3.55, and 3.35 while hart 4 makes uncached loads and I-cache refills
(no target); the unrolled-loop figures (first issue to last retire) 3.74 (four harts) and 3.41
(one hart); MSHR entry lives 28 cycles (four harts: 28 to 38, mean 28.0).
``top_crc_ext`` retires 57,041 compute instructions, all compared with the model and with Spike,
with up to four AXI transactions outstanding. ``top_errors`` sees the five expected traps
(SLVERR, DECERR, poison, device SLVERR, firewall) on every compute hart (four, two in bring-up). Sensitivity: a single changed register value in the Spike log makes ``top_boot`` fail at that
record, one changed hart-3 record makes ``top_ipc4`` fail there, one DTCM word written behind the
model's back makes ``top_rand_cmp`` fail.

D-cache disabled, changes under traffic, EMU banks, unordered writes to LR/SC granules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four top-level tests of cases that the tests above leave out. Each runs in server-main and
bringup-min on fixed seeds; the expected values come from the unit chapters, the reference model
of the EMU (``dv/ref/idscp_ref_emu.sv``) and the instruction-set model. The checks of these
tests have names, printed as ``check <name>`` in their error lines (the checks they inherit from
the shared base classes, such as the verdicts and the retire comparison, print theirs without a
name).

* ``top_rand_mt_dcoff`` (programs ``rand_mt_1`` and ``rand_mt_2`` with ``rand_cc_mt4_1/2``,
  bring-up ``rand_cc_mt2_1/2``, of ``top_rand_mt``): before each boot release the bench writes
  DC_CTRL through the AXI subordinate with the enable bit 0 and the prefetch bit 1 and reads it
  back (``dcoff_ctrl_write``, ``dcoff_ctrl_read``; ``dc_enable`` of the complex low,
  ``dcoff_enable_low``). The D-cache chapter then treats every cacheable segment as
  non-cacheable (loads through the uncached port after commit), and the prefetcher, which serves
  cacheable demand loads only, has nothing to prefetch. Checks: every record of every hart
  against the reference model and Spike and the DTCM blocks read back, as ``top_rand_mt``; the
  AXI checks of ``idscp_top_axi_sb``; no transaction of the D-cache's fill source
  (``dcoff_no_fill``); at least 100 uncached loads of the cacheable segment 8 in each run
  (``dcoff_uncached_seen``).
* ``top_seg_fw`` (firmware ``seg_fw_cc_<n>``, compute program ``seg_fw_cmp_<n>`` on every compute
  hart, ``seg_fw_test.h``): while the harts load from segment 10, store to segment 11 and to
  their firewall words in the DTCM, the control core runs eight steps, each writing segment 10's
  attributes (cacheable, device, non-cacheable, cacheable with compute access off), segment 11's
  compute access enable and the private window (moved down over the firewall words or back),
  reading them back and publishing an odd epoch word, then 64 quick changes. An iteration of a
  hart that reads the same odd epoch before and after its accesses checks them against that
  step (load fault iff segment 10 closed, else its pattern; store fault iff segment 11 closed or
  the window covers the word; ``segfw_stable``; ``segfw_steps_seen``: every step seen by every
  hart). After each iteration the hart also makes racing accesses (four device stores, four
  firewall-word stores, a load) that stay in the store buffer while a change lands. The probes
  keep their own copy of the segment table and the window from the accepted register writes and
  check every accepted AXI request and every compute DTCM write (AXI chapter: the compute-enable
  check at acceptance, the address extension and AxCACHE one cycle later, a denied request
  completed with an error and a cause-4 event; TCM chapter: a window change acts on grants from
  the cycle after the write; ``segfw_axi_deny``, ``segfw_axi_order``, ``segfw_axcache``,
  ``segfw_deny_event``, ``segfw_fw_block``, ``segfw_fw_event``, ``segfw_fw_content``,
  ``segfw_open_at_end``). The scoreboard explains every access fault of a compute hart by the
  history (segment closed or word in the window at some cycle from the hart's previous retire
  to the trap, or a denial of the hart's request; ``segfw_fault_explained``), and every precise
  firewall fault must have the load-store unit's firewall event of its hart and address (D-cache
  chapter, Errors; ``segfw_lsu_fw_event``). ``segfw_races`` requires all three AxCACHE kinds of
  segment 10, a denial at the AXI manager and a write blocked by the TCM's window.
* ``top_emu_banks`` (firmware ``emu_banks_cc``, compute program ``emu_banks_cmp`` on harts 1 and 2,
  their ``_2`` builds for bring-up, ``emu_banks_test.h``): every bank first reaches its threshold
  through a count write (``B_CE_COUNT`` = threshold - 1 raises nothing, = threshold one
  interrupt). Then words that keep a single-bit error (a check bit flipped by the injection
  registers; the scrubber is off) are read at once by the control core (ITCM), hart 1 (DTCM bank
  0), hart 2 (a D-cache line filled with the data injection armed, then hit) and the bench
  (16-beat FIXED bursts of the AXI subordinate on a DTCM bank 1 word), so corrected events of
  several sources meet in one cycle: server-main banks 0, 1 and 3, bank 1 from its two DTCM
  ports; bring-up all of them in bank 0. The busiest bank counts from 0xFFF0 with threshold
  0xFFFF (saturating adds of several events). The handler serves every bank whose flag is set
  (count write 0). The probes step the EMU's reference model in every cycle with the events and
  register requests that reach the EMU and compare every bank's record, sequence number, count,
  threshold, control and flag, ``irq_o`` and every EMU register response (``emu_model``).
  Checks besides: at least 10 cycles with two or more corrected events in one bank and (server-main)
  10 with events in two or more banks (``emu_same_cycle``); a threshold-flag rise with the
  interrupt enabled in every bank, three or more in each bank with a source
  (``emu_thr_every_bank``); the handler's interrupt count per bank equal to the flag rises
  (``emu_irq_count``); the bursts read the corrected value (``emu_burst_data``). Banks without a
  source that software can drive (server-main 2, 4 to 7, bring-up 1: I-cache, register file,
  voters, AXI, firewall, watchdog and quiesce sources, whose events are uncorrected or need an
  upset) reach their threshold through count writes only.
* ``top_lrsc_race`` (firmware ``lrsc_race_cc_<n>``, compute program ``lrsc_race_cmp_<n>``,
  ``lrsc_race_test.h``): every compute hart runs 40 iterations of LR.W, a wait of 0 to 66 loop
  turns and SC.W on its own granule; the control core (word and byte stores to the granules,
  word stores to the neighbouring words), the other harts (a word store to the next hart's
  granule or neighbouring word after some of their SCs) and the bench (word and byte writes
  through the AXI subordinate at random gaps) write at times that no program orders with the
  LR and SC. The probes take every grant of the TCM's ccd, ext and cmpd ports and the
  pipeline's reservation clears and apply the TCM chapter's reservation rule (set by LR at its
  grant; cleared for every hart on the word by a write with a byte enabled in it, an AMO or a
  successful SC; an SC clears its own; ``resv_clear`` at the edge, winning over an LR of the
  cycle; an SC sees the grants up to the cycle before it). Each SC's verdict is compared with
  the sc_fail bit of its TCM response (``race_sc_fail_bit``), with its retire record
  (``race_sc_result``) and with the result word the hart stores (``race_res_word``); each LR's
  value with the word at its grant (``race_lr_value``); the granules' final contents with the
  writes in grant order (DTCM read back). Two runs with different AXI timing. ``race_cases``
  requires successes, successes with a neighbouring write between LR and SC, and failures
  through a write of the control core, of the subordinate and of another hart in each
  configuration; ``race_no_other_clear`` requires that no SC failed without such a write.

Results (``make test TESTS="top_rand_mt_dcoff top_seg_fw top_emu_banks top_lrsc_race"``, seed 1):

* ``top_rand_mt_dcoff``: both configurations pass; server-main 2,333 and 2,201 uncached loads of
  the cacheable segment in the two runs, no D-cache fill, 48,056 AXI checks; bring-up 1,144 and
  952.
* ``top_emu_banks``: both configurations pass; no mismatch against the model in 30,015
  (server-main) and 10,497 (bring-up) cycles and 244 / 120 register responses; server-main 46
  cycles with two events in bank 1, 263 cycles with events in two or more banks, flag rises per
  bank 3, 8, 1, 4, 1, 1, 1, 1; bring-up 190 cycles with two or three events in bank 0, 15 and 1
  flag rises. Its first run found a race of the firmware (the busiest bank's count written
  before its threshold raised a flag that the threshold write removed before the handler ran),
  not of the design.
* ``top_lrsc_race``: both configurations pass; server-main 320 SCs: 151 successes (56 with a
  neighbouring write between LR and SC), failures through the control core 37, the subordinate
  78, another hart 54; bring-up 160 SCs: 76 (25), 15, 46, 23. The shortest distance from an LR's
  grant to the write that cleared its reservation was 1 cycle, from that write to the SC's
  grant 6 (server-main) and 3 (bring-up) cycles.
* ``top_seg_fw``: both configurations pass (``make test TESTS=top_seg_fw``); every precise
  firewall fault of a compute hart (server-main 418, bring-up 290) has the load-store unit's
  firewall event of its hart and address, the probes count as many firewall faults committed in
  the load-store unit's W stage and events at the EMU's compute firewall port, and no event is
  left without its fault. On the RTL before the commit rule was settled (the compute pipeline
  answered every FAULT with ``lsu_commit`` = 0, the load-store unit reports the event only for a
  FAULT answered with 1) the server-main run failed at ``segfw_lsu_fw_event`` alone with 0 of
  418 matched. The other figures: server-main 1,091 AXI requests accepted, 30 denied (each with
  its cause-4 event), 1,061 AR/AW checked against the table of their cycle, segment 10
  transactions with AxCACHE device 113, non-cacheable 97, cacheable 33; 12 compute DTCM writes
  blocked by the window of their grant cycle and 5,659 written; faults explained: 89 loads of a
  closed segment, 496 stores to a closed segment, 418 stores to the window (no load fault from a
  denial occurred); 45 or 46 iterations per hart inside a step, every step seen by every hart.
  Bring-up: 842 accepted, 33 denied, 30 writes blocked, 69 or 70 iterations per hart inside a
  step. The test does not count firewall stores that an older event killed at W (their absence
  of an event is checked only as part of "no event without its fault").

Fetch fairness at the ITCM and a restart behind a silent uncached load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two top-level tests of the customer's requirements that thread select skips stalled or sleeping
harts and a release has no hang, and that a per-hart restart quiesces the hart, cancelling its
requests and dropping late responses by ID. Their programs are compared with the reference
model only (code below ITCM offset 0x2000: firmware linked by ``link_cc_lo.ld`` below 0xC00,
compute code by ``link_cmp_lo.ld`` from 0xC00, which fits both configurations).

* ``top_itcm_fair`` (server-main; firmware ``itcm_fair_cc``, compute program ``itcm_fair_cmp``,
  ``itcm_fair_test.h``): the control core polls a DTCM word from its ITCM code; harts 1 and 2
  spin in a ``j .`` in cacheable segment 8 (I-cache hits), hart 3 in a ``j .`` in the ITCM, hart
  4 runs a loop in the ITCM (twelve ``addi``, a ``sw`` to the DTCM, a ``j`` back). Two runs,
  undisturbed and with a run-controller restart of hart 4 at 20,000 cycles; each counts every
  hart's retire records in eight windows of 5,000 cycles from hart 4's first record. Bounds,
  derived in the test class from the chapters: a compute ITCM request is granted within L + 7
  cycles (TCM chapter, L = 16 the reset value of STARVE), a hart waiting for an ITCM block gets
  one within N = 4 such requests (round-robin, front-end chapter), an iteration of hart 4 needs
  at most 9 blocks, N x 14 issue cycles, the store's L + 3 and 16 for the redirect: at most 919
  cycles, so at least 70 records of hart 4 per window (the restart sequence's overlap, RESTART
  write to the end of the register walk, taken out of its window), and at least 16 of each
  ``j .`` hart (at most 3 blocks per instruction). At the end the firmware clears every RUN bit
  and the DTCM word holds hart 4's last retired store, 12 times its stores since its last start.
  Bring-up has two compute harts, one per fetch source at most: the pattern needs server-main.
* ``top_restart_unc`` (server-main, bringup-min; firmware ``restart_unc_cc``, compute program
  ``restart_unc_cmp``, ``restart_unc_test.h``): segment 9 device memory open to compute, the AXI
  memory agent holding 0x90F0_0000 silent (reads accepted, never answered). Hart 1 loads from it;
  the bench writes the go word 60 cycles after the load's AR, and the firmware writes
  RESTART_PC[1] and RESTART bit 1 (checked 70 to 100 cycles after the AR). The new program's
  first access reads INTC T_THRESHOLD[1] (set to 5 by the firmware); each iteration then writes
  the fast-page HEARTBEAT, makes an AMOADD.W in the DTCM and loads an answered device word, and
  checks the three values. Four phases from a reset: AXI TIMEOUT 0 and 3,000, each with the
  silent subordinate never answering and with a late answer (the agent's ``release_silent``,
  the marker 0xBAD001D0, released when the new program's own device load has gone out). With
  TIMEOUT 3,000 the loop runs until 600 cycles past the old load's time-out. Checks: every
  record of the new program within 64 cycles of the one before (the first within 31 + 64 of the
  restart pulse; 64 is about twice the longest per-access sum of the chapters' latencies, the
  DTCM AMO behind the control core's polls), its first record at the restart PC and its first
  access the T_THRESHOLD read, its values, no register write of the marker after the restart,
  the AMO word equal to the iteration count, hart 1's heartbeat flag set (firmware), the exit
  word and the firmware's verdict within 4,000 cycles of the stop word (cycle watchdog).

Results (``make test TESTS="top_itcm_fair top_restart_unc"``, seed 1): both pass.
``top_itcm_fair``: hart 4 retires 1,235 to 1,251 records per window (bound 70), harts 1 and 2
about 1,562, hart 3 about 625 (bound 16), with and without the restart (RESTART write to the
pulse 5 cycles). ``top_restart_unc``, both configurations, every phase: the restart completes
without a quiesce time-out (run-controller EVENT 0x002), the new program's first access retires
69 cycles after the restart pulse, its longest wait between records is 19 cycles (bound 64).
On the RTL before the front end's per-port turns and the park port's per-epoch pending flags
both fail: hart 4 retires 8 records in its first window and none after it (the restart gives it
2); the new program waits at its first access for ever with TIMEOUT 0, until the old load's
time-out with TIMEOUT 3,000 (1,906 cycles after the restart pulse), until the answer otherwise.

Fetch fairness at the I-cache lookup port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``top_ic_fair`` (server-main; firmware ``itcm_fair_cc`` of ``top_itcm_fair``, compute program
  ``ic_fair_cmp``, ``ic_fair_test.h``, linked by ``link_cmp_icfair.ld``): the I-cache analogue of
  ``top_itcm_fair`` (front-end chapter, fetch thread select: a registered turn and a round-robin
  pointer per fetch port). Hart 1 runs a chain of three jumps whose lines share one I-cache set
  (three lines in a two-way set: every block misses and refills, so the arrays are written again and
  again and the lookup port is not ready in each beat's write cycle); hart 2 spins in a ``j .`` in
  the ITCM (its fetches are selected in the cycles the lookup port is not ready, which would move a
  round-robin pointer shared by both ports); hart 3 spins in a ``j .`` in cacheable memory (I-cache
  hits) and hart 4 runs its loop in cacheable memory (twelve ``addi``, a ``sw`` to the DTCM, a
  ``j``: seven blocks, I-cache hits), so harts 3 and 4 compete for the port's free cycles. The AXI
  memory leaves a random cycle without a read beat in 50 % of the cycles with one ready, so that a
  refill's beat writes are spread and the port is free in single cycles between them. Two runs,
  undisturbed and with a run-controller restart of hart 4 at 20,000 cycles, each counting every
  hart's retire records in eight windows of 5,000 cycles. Bounds, derived in the test class from the
  chapters: the port is not ready for at most 8 cycles in a row (I-cache chapter: two refills of
  four beats, one write cycle per beat, a third refill needs a lookup), a turn lasts at most 8 + 2
  cycles and a waiting hart gets its turn after at most N - 1 = 3 others (front-end chapter), so a
  lookup within 40 cycles; an iteration of hart 4 needs at most 9 blocks, N x 14 issue cycles, the
  store's L + 3 and 16 for the redirect: at most 451 cycles, so at least 154 records per window (the
  restart sequence's overlap taken out of its window); hart 3's ``j .`` at least 35 (three blocks
  per instruction); harts 1 and 2 at least one. The bound was chosen, as in ``top_itcm_fair``, from
  the rules' worst case, so it catches a starvation, not a smaller loss of fairness. Probes
  (``idscp_top_ic_fair_probes.svh``, over each run's eight windows) check that the pattern is
  created: at least 200 single free cycles of the lookup port (ready between two cycles that are
  not), at least 20 lookups of hart 4 accepted in such a cycle and ITCM fetches selected in at least
  200 cycles with the port not ready (minima of the probe, below the counts measured). At the end
  the firmware clears every RUN bit and the DTCM word holds hart 4's last retired store, 12 times
  its stores since its last start; every record is compared with the reference model. Bring-up has
  two compute harts, too few for a hart at the ITCM and two at the lookup port: server-main only.

Results (``make test TESTS=top_ic_fair``, seed 1): pass; per window hart 4 retires 1,897 to 1,955
records (bound 154), hart 3 1,556 to 1,595 (bound 35), hart 2 1,237 to 1,251, hart 1 221 to 226.
Probes, undisturbed run / run with the restart: the lookup port not ready in 7,145 / 7,160 cycles
and free in 1,375 / 1,321 single cycles, of which hart 4 took 388 / 336 and hart 3 859 / 843;
ITCM fetches selected in 2,082 / 2,087 cycles with the port not ready; hart 4 held the lookup
turn in 743 / 697 cycles with the port not ready. The test's first version, with the read beats
back to back, left the port free in no single cycle (its 8,428 busy cycles came in runs of four,
one refill's beats): the gaps are what creates the pattern. On a scratch copy of the RTL whose
front end gives no lookup turn (its waiting mask ``ic_wait`` tied to 0, so that one round-robin
pointer serves both ports as before the turns) the test passes too, with about the same figures
(hart 4 at least 1,885 records per window, 310 / 282 lookups in single free cycles): the port
is not ready in about 18 % of the cycles, and the looping hart also finds free runs of several
cycles, so the test does not show that a single pointer would starve it (``top_itcm_fair`` does
show it for the ITCM port). A pattern that leaves the lookup port free only in single cycles
needs more refill beats than one missing hart and two refill slots give; the front-end unit test
``fe_fair`` drives that pattern at the lookup port directly and fails on that scratch copy
(section "Lookup-port turn, exclusive-access errors and restarts, atomics killed at W, trace RAM
overload").

AXI exclusives (top_excl_*)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tests of LR.W, SC.W and the AMOs to external segments marked exclusive-capable (architecture
chapter; D-cache chapter, Exclusive accesses; AXI chapter, Exclusive accesses and Errors; AMBA
AXI protocol specification, section A7.2). Firmware ``excl_cc.c`` and compute program
``excl_cmp.c`` with the case constants of ``excl_test.h`` (one build per case); the firmware
maps segment 8 cacheable, 9 device, 10 non-cacheable exclusive-capable, 11 non-cacheable and 12
cacheable exclusive-capable, reads the entries back (the attribute reads 0 without AXI
exclusives) and checks the AXI bank's EMU records of each case (valid, uncorrected, source AXI,
hart, address, syndrome); every compute hart checks its own faults (cause, mtval, no rd written:
rd holds a known value before a faulting atomic) and values. Base class
``dv/unit/top_excl/idscp_top_excl_test.sv``: runs from a reset each, the reference model's
atomic rule (atomics performed in the DTCM and in the exclusive-capable segments only, elsewhere
cause 7; the subordinate's answers entered in the model memory as exclusive-access faults) and
scoreboard ``idscp_top_excl_sb``: a successful SC needs an LR of its hart to the word since its
last trap, SC or restart (no stale success); the data of successful SCs and the old values of
AMOs are kept per word for atomicity checks; where SC outcomes depend on timing (several harts
on one word, competing writes) the model takes the LR and AMO values and SC outcomes from the
design and every other field is compared, otherwise the model predicts every record.

.. list-table::
   :header-rows: 1

   * - Test (configurations)
     - Checks
   * - ``top_excl_count`` (server-main)
     - Harts increment a counter by LR/SC loops and one by AMOADD.W in segment 10 and in segment
       12, 24 times each, then meet at a DTCM barrier and read the counters. Run 0: hart 1 alone,
       no back-pressure, every SC succeeds: compared with the model and with Spike (the only run
       of these tests whose SC outcomes are deterministic). Runs 1 and 2: harts 1..4, timing
       profiles with back-pressure, latency up to 40 cycles, out-of-order answers: the counters
       exact in the AXI memory (96), the successful SC data 1..96 and the AMO old values 0..95
       each exactly once per counter, no stale SC success, each hart's values only grow, a load
       of a counter after the hart's own update reads that update or a later one, the exact
       counters read after the barrier, one EXOKAY write per increment; SC failures printed.
   * - ``top_excl_compete`` (server-main)
     - Competing writes of the agent (adding 0x100) after the first 5 exclusive reads of the SC
       word: 5 SC failures (rd = 1, the word as the other manager left it), then 8 increments;
       after the first 3 of the AMO word: the AMO retries and returns the last competing value;
       after each of the AMO fail word's: after 16 exclusive reads and writes (the chapter's
       ``ExclAmoAttempts``) the AMO faults with cause 7, mtval, no rd, the word as left by the
       other manager, EMU record cause 7 with the write bit. Counts of exclusive reads and writes
       per word, of competing writes. Two runs (timing profiles 0 and 1).
   * - ``top_excl_never`` (server-main)
     - Subordinate without exclusive support: AMOADD.W faults (cause 7) after one exclusive read
       and no write, LR.W faults (cause 5), each with the EMU record cause 6; the SC after the
       LR returns 1 without a bus access; no exclusive write reaches the subordinate; the words
       unchanged.
   * - ``top_excl_err`` (server-main)
     - SLVERR and DECERR on the exclusive read of an LR (cause 5) and of an AMO (cause 7) and on
       the exclusive write of an SC and of an AMO (cause 7): mtval, no rd, no retry, the word
       unchanged, one exclusive read (and one write for the write cases) per case, the AXI
       manager's bus-error record (cause 1 or 2, write bit, source ``MEM_SRC_UNC``). RUSER
       poison on the exclusive read of an LR (cause 5) and of an AMO (cause 7): no write, no
       record (the AXI bank is empty at the end).
   * - ``top_excl_noattr`` (server-main, bringup-min)
     - LR.W, SC.W, AMOADD.W and AMOSWAP.W to segments 11, 8 and 9 (no attribute): cause 7,
       mtval, no rd, the words unchanged, no AXI write to them, no exclusive access. Bring-up
       (no AXI exclusives): segment 10, written with the attribute, faults the same way, and no
       exclusive access is made at all. Server-main: an SC to the DTCM after an LR to segment 10
       returns 1 without writing, and the SC to the LR's word after it fails too (every SC ends
       the reservation, A extension).
   * - ``top_excl_cache`` (server-main)
     - A line of segment 12 in the D-cache; the bench changes both words in the AXI memory behind
       it; the LR reads the new value, the SC succeeds, loads of both words after it read the
       memory; with the line cached again and the second word changed once more, an AMOADD.W
       invalidates it too. Every record against the model; two exclusive reads and writes.
   * - ``top_excl_restart`` (server-main)
     - Hart 1 takes an LR in segment 10 and is restarted four times (the two-bit epoch returns
       to the LR's, so the agent's monitor of that ID would grant a write); its first SC after
       the restarts returns 1 and sends no write, the word unchanged; a new LR/SC pair succeeds.
       Then an ECALL between LR and SC (rd = 1, no exclusive write) and a store of the hart to
       the word between them (its store-buffer write ends the monitoring: exclusive write
       answered OKAY, rd = 1, the word holds the store's value). Restarts counted; four
       exclusive reads, two exclusive writes, one EXOKAY.
   * - ``top_excl_restart_mt`` (server-main)
     - The counters of ``top_excl_count`` on harts 1..4 while the firmware restarts hart 2 three
       times in its loop (hart 2 then starts its loop anew). Per counter, with F its final value:
       the data of the successful SCs and the AMOs' old values are distinct and below F (no
       update lost or repeated) and at most one per restart is missing (the D-cache chapter lets
       the subordinate perform the write of a sequence cancelled after the write was sent, with
       no record); three restarts; no stale SC success. Two runs (timing profiles 1 and 2).

The response time-outs of exclusive accesses, a device segment, a restart placed between an
AMO's exclusive read and its write, an SC to the DTCM after an SC to an exclusive segment, the
LR/SC latency and system-bus traffic beside exclusive sequences are tested by ``top_excl_timeout``,
``top_excl_device``, ``top_excl_amo_restart``, ``top_excl_dtcm_sc``, ``top_excl_latency`` and
``top_excl_sba`` (section "Lookup-port turn, exclusive-access errors and restarts, atomics killed
at W, trace RAM overload").

Results (``make test TESTS=top_excl``, seed 1, on the RTL of this revision): 5 of 9 pass
(``top_excl_compete``, ``top_excl_never``, ``top_excl_err``, ``top_excl_restart``,
``top_excl_noattr`` in bringup-min); 4 fail:

* ``top_excl_count``, ``top_excl_cache`` and ``top_excl_restart_mt`` fail only their check
  ``excl_axcache``: the exclusive reads and writes to the cacheable exclusive-capable segment 12
  carry AxCACHE 0b1111 (the AXI chapter takes AxCACHE from the segment table for exclusive
  accesses as well), which section A7.2 of the AMBA AXI protocol specification does not allow
  (an exclusive access must not be marked cacheable, so that the subordinate's monitor sees it).
  Every other check of these tests holds: the counters are exact (96 per counter with four
  harts), each value of a counter is written or returned exactly once, run 0 of
  ``top_excl_count`` matches Spike record by record (1,297 records of hart 1), the stale line is
  invalidated, and under three restarts of hart 2 no update is lost or repeated (in the second
  run two AMO writes of cancelled sequences were performed without a record, which the D-cache
  chapter allows). SC failures of the four-hart runs: 30 and 17 of 192 LR/SC increments.
* ``top_excl_noattr`` (server-main) fails: after an LR.W to segment 10, an SC.W to the DTCM
  returns 1 as the D-cache chapter specifies, but the hart's local reservation survives it, so
  the next SC.W to the LR's word succeeds and writes the memory (0x5E000501 at 0xA000_0500).
  The A extension requires every SC, successful or not, to end the hart's reservation; the
  chapter's list of what clears the local reservation omits the SC to the DTCM.

Instruction trace (top_trace_*)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Top-level tests of the instruction trace unit (trace chapter), written from that chapter and the
*Efficient Trace for RISC-V* specification (chapters "Instruction Trace Encoder Output Packets"
and "Decoder"); server-main only (``Cfg.trace``) but ``top_trace_regs``. The expected sequence
of every hart is its own retire records: the testbench decodes the trace with the program image
and compares the reconstruction with them.

* Decoder (``dv/top``, one class per file): ``idscp_trace_parser`` splits the 64-bit words read
  from the trace RAM (TR_RPTR, TR_RDATA_LO/HI through the APB agent) or from the system-memory
  buffer (the AXI memory agent's memory) into frames, skipping words before the first header,
  and checks each frame (L in 1..10, continuation words with bit 63 clear, hart ID below N + 1,
  the stored bits above 8L - 1 the sign extension, a payload of formats 1 to 3);
  ``idscp_trace_pkt`` holds the fields of formats 1, 2 and 3 in the chapter's layouts;
  ``idscp_trace_isa`` classifies instructions (length, branch, inferable jump, uninferable
  discontinuity) from the RISC-V specifications; ``idscp_trace_decoder`` follows each hart's
  program through its image as the E-Trace reference decoder does (branch maps, differential or
  full addresses, the packet address at an uninferable discontinuity, the tentative stop at an
  address reached without one, the updiscon bit) with the chapter's decoding rules (traps as
  items: subformat 1 with thaddr = 1 gives the trap at the successor of the last instruction and
  the handler's first instruction, thaddr = 0 the trap at its mepc; a start packet in sync is the
  successor of the last item; ended_rep and trace_lost end a segment; decoding starts at the
  first format 3 packet); every inconsistency is a decode error. ``idscp_trace_retire_log``
  keeps every retire record of each hart with its cycle; ``idscp_trace_filter`` is the chapter's
  qualification (hart enable, privilege, address range, inversion); ``idscp_trace_checker``
  places each segment at the first run of consecutive retire records that it equals
  (instruction: same PC; trap: same mepc, cause code, interrupt bit and tval), a hart's first
  segment of a window searched from its first record retired in or after the access cycle of
  the enabling write (trace chapter, Limits: no record before it is traced, and inside a loop of
  identical iterations an earlier start matches as well, shifted by whole iterations), each
  later one from the end of the one before; it counts a mismatch for a segment that matches
  nowhere; with a complete trace (no drop, the sink
  not full and not wrapped) every qualified record of the interval must be traced and no other
  (the interval's ends, the cycles at which the enable and disable writes complete, are taken
  with 8 cycles of tolerance). A loop without any branch or uninferable jump (a WFI loop) sends
  no packet, so the trace cannot count its laps: records of further laps back to a tentative
  stop are taken as traced and counted apart.
* Trace side of a test (``dv/unit/top_trace/idscp_top_trace_ctl.sv``): programs TR_CTRL
  (clear, then enable, mode, sink, timestamps, resync period, hart enables), TR_FILTER and the
  range before the boot release; ends an interval when the sink holds a number of words or the
  run ends: disables the trace, polls TR_STATUS.busy (at most 64 reads, then 200 cycles; with
  the system-memory sink until TR_AXI_WPTR stays unchanged over four reads 50 cycles apart, then
  200 cycles), reads
  TR_STATUS and the write pointer, reads the words from the oldest, checks the timestamp flags
  of TR_CTRL.ts and the timestamps' order, decodes and compares; with windows, clears and
  enables again. ``idscp_top_trace_test`` runs a list of programs with it, each from a reset.
* ``top_trace_mt``: every hart traced (control core and harts 1..4) through the random programs
  of ``top_rand_mt`` generated without code written at run time (``trace_cc_mt4_1/2``,
  ``trace_mt_1/2``, ``--exclude patch``): branches, jumps, direct and indirect calls, returns,
  compressed code, exceptions of every kind of the generator and external, timer and software
  interrupts on every compute hart, interrupts of the control core. Run 1 with differential
  addresses, timestamps on format 3 frames and a start packet after 16 packets; run 2 with full
  addresses and a timestamp in every frame. Stop mode, windows of up to about 970 words, each
  complete; each hart must have traced exceptions, each compute hart interrupts. The retire
  streams are also compared with the model and Spike.
* ``top_trace_ram``, ``top_trace_filter``, ``top_trace_axi`` and ``top_trace_busy`` run
  ``trace_work_cmp`` on harts 1..4 from the ITCM (firmware ``trace_boot_4``): loops, forward
  branches, calls of functions that are not inlined and their returns, a switch, compressed and
  full-length code, about 10,000 instructions per hart; its Spike log is compared as well.
* ``top_trace_ram``: one interval longer
  than the RAM. Stop mode: TR_STATUS.full, no drop counted, TR_WPTR at most D, every hart's
  reconstruction one segment from its first record. Wrap mode (start packet after 8 packets):
  TR_STATUS.wrapped, words read from TR_WPTR, packets before each hart's first sync skipped,
  every hart's reconstruction one segment up to its last record before the disable.
* ``top_trace_filter``: hart filter (harts 0, 2, 4: no packet of harts 1 and 3), address range
  [mix, main) of ``trace_work_cmp`` (its called functions) and the same range inverted, privilege
  filter on the control core alone (``trace_priv_cc``: 24 entries into user code by MRET, each
  left by ECALL) with machine mode only, user mode only and both; every run complete against its
  filter; the privilege of the control core's retire records checked against the user code's
  symbols.
* ``top_trace_drop``: harts 1..4 run ``trace_flood_cmp`` (a loop of four calls of leaf functions
  and a branch: every return target is reported) with full addresses, a timestamp in every frame
  and a start packet after 2 packets of a hart, in wrap mode; run 1 writes the trace RAM, run 2
  the system-memory buffer through AXI with 20 to 60 cycles of latency (a sink far slower than
  the packets, so the funnel and the FIFOs overflow). Run 2 (and run 1 if it drops): drops
  counted in TR_STATUS, compute harts marked lost, support packets with trace_lost in the
  stream, a new segment after each, every segment equal to the retire records. Run 3 runs the
  same programs untraced: in each traced run every hart's records and their cycles, counted
  from its first record, are those of the untraced run up to the run's end (the encoder never
  stalls a hart). Reference model only.
* ``top_trace_axi``: the system-memory sink at 0x8800_0000: a 64 KB buffer in stop mode traced
  in windows, each complete; a 2 KB buffer in stop mode (full, the first packets) and in wrap
  mode (wrapped, the last packets); no write error.
* ``top_trace_busy``: after the disable write and once TR_STATUS.busy has read 0, 32 more reads
  while the harts run on must find busy clear (check ``busy_idle``).
* ``top_trace_crc``: the four-hart CRC32 program from cacheable external memory (``crc_ipc4``
  with ``cc_boot_ext4``; the control core polls in a two-instruction loop) traced in windows,
  each complete.
* ``top_trace_regs`` (server-main and bringup-min): without the trace unit every offset of the
  window 0x080..0x0FF answers reads and writes with PSLVERR, the module block beside it still
  answers; with it, every register's reset value, TR_CFG (D and N + 1), PSLVERR at the offsets
  that name no register (0x0B4..0x0FC), the fields read back with the bits that read 0 cleared,
  and byte strobes.
* ``top_trace_trig``: TR_CTRL.trig with, on each compute hart, an execute trigger with trace
  action start at the entry of ``mix()`` of ``trace_work_cmp`` and one with trace action stop
  at the entry of ``step()``: in each pass each hart traced from the first call of ``mix()``
  (its first instruction traced) to the next entry of ``step()`` (traced last); the control
  core, without a trigger, never traced; complete against that qualification (the test's
  windows leave some trigger windows untraced; at least 8 per hart are traced); no halt or
  breakpoint in the cores (the harts run to their end).
* ``top_trace_trig_mem``: TR_CTRL.trig with a load or store start trigger and a load or store
  stop trigger on each compute hart running ``trace_work_cmp``, matched on the data address
  with three kinds of TRIG_MASK: hart 1 starts on any store and stops on any load (a window
  from the stack stores of each call of ``step()`` to its first load, and windows of adjacent
  records at the end of ``main()``), hart 3 the reverse; hart 2 starts only on a store into the
  mailbox page (TRIG_ADDR = 0x0010_0800, TRIG_MASK = 0xFF; stack and data lie below it) and
  stops on any load; hart 4 starts on any load and stops only on the store to its DONE word
  (TRIG_MASK = 0). The expected qualification is the chapter's rule applied to the retire
  records' data addresses (compared with Spike by the scoreboard); complete against it in every
  window; every compute hart has trigger windows opened and closed inside the traced intervals.
* ``top_trace_rcv``: the stimulus of ``top_rcv_rc4`` (ROLLBACK commands at random points of
  harts 1..4 running ``rcv_crc_long``) traced on every hart in windows of the trace RAM: every
  rollback record must come out of the trace as a trap item with the checkpoint PC, trigger
  code 4 and tval = D, followed by the re-execution from the checkpoint PC (trace chapter,
  "Items and classes"); complete windows; each compute hart has traced rollbacks.
* ``top_trace_dbg``: the phases of ``top_dbg`` traced in windows that the test opens and closes
  between its own APB accesses: the halt phase with every hart; each hart's halt, abstract
  accesses (the dump routine run at another dpc and left by EBREAK into debug mode, dpc
  restored), 30 single steps (an ECALL trap, MRET), trigger halts and breakpoint exceptions and
  its resume with that hart alone enabled; the restart phase (halt on restart) with every hart.
  Each window's reconstruction equals the retire records (a resume at another dpc or a restart
  is a discontinuity: ended_rep and a new start), complete when the RAM did not fill; every
  hart has traced exceptions.

Results (``make test TESTS="top_trace"``, seed 1):

* ``top_trace_regs`` passes in both configurations; ``top_trace_mt``, ``top_trace_ram``,
  ``top_trace_filter``, ``top_trace_axi``, ``top_trace_drop``, ``top_trace_busy`` and
  ``top_trace_trig`` pass (``top_trace_trig``: 3 windows, 52 trigger windows traced, 19,478
  items, every record inside a trigger window traced and no other).
* ``top_trace_mt``: 12 windows, 9,028 words, 5,623 packets; 108,028 reconstructed items equal to
  the retire records (control core: 46,527 instructions, 64 exceptions, 167 interrupts; each
  compute hart 14,681 to 15,929 instructions, 53 to 73 exceptions, 84 to 111 interrupts), no
  mismatch, decode or frame error; 224 records in further laps of WFI loops.
* ``top_trace_ram``: stop mode 1,024 words (full), wrap mode 1,024 words holding 929 frames and
  95 start packets, each hart one segment. ``top_trace_filter``: 10 windows, 174 segments,
  82,478 items, every run complete against its filter. ``top_trace_axi``: 3 windows, 3,133
  words from the system-memory buffer. ``top_trace_busy``: busy clear in all 96 reads after the
  drains.
* ``top_trace_drop``: the trace RAM keeps up with this program (run 1: no drop; the harts
  retire about 0.09 instructions per cycle each in the call loop); with the slow system-memory
  sink (run 2) TR_STATUS counts 40,120 drops and marks harts 0 to 4, and the buffer holds 1,196
  support packets with trace_lost, each followed by a new segment that equals the retire
  records (1,200 segments). Both traced runs retire the same records at the same cycles as the
  untraced run (hart 1: 6,136 records in 64,585 cycles).
* ``top_trace_crc`` passes: 4 windows, 2,469 words, 292,177 items in 20 segments, every window
  complete. In window 1 the control core runs its two-instruction polling loop (the load at
  0xfe, the taken branch at 0x100) for the whole window; its 33,533 reconstructed items match
  the retire records from any iteration of the loop (trace chapter, Limits), and the checker
  places them at its first record in or after the access cycle of the enabling write, so that
  they end at the record of cycle 150,630, the last one before the cycle in which the disable
  write completed (150,632). In an earlier revision's run (window 1 from the branch at cycle
  83,566 to the load at cycle 150,428), placed at the earliest match inside the 8-cycle
  tolerance instead (cycle 83,558), they ended two iterations early and the last qualified
  record was reported missing.
* The checker still fails a trace that loses packets (both runs on a copy of the RTL changed for
  the purpose, not kept): without the encoder's flush at a disable (a held item decided only by
  a next item), ``top_trace_crc`` fails in window 3, where the compute harts stop retiring before
  the disable: 99 qualified records of harts 1 to 4 missing from the trace (hart 1: 69, from
  cycle 233,152 on). With the packet decided at a disable and its end support packet dropped
  (the last packets of each hart's window), it fails in every window of every hart: 1,313
  qualified records missing, among them 11 of the control core's polling loop in window 1 (its
  reconstruction ends at cycle 150,298, the write completed at 150,328). Dropping that packet
  alone stops the run at the encoder's assertion that an end support packet follows a packet.
* ``top_trace_trig_mem`` passes: 2 windows, 39 segments, 16,733 items, every window complete
  against the trigger windows; trigger windows opened (closed) inside the traced intervals and
  traced instructions: hart 1 18 (17), 324; hart 2 3 (2), 14; hart 3 17 (16), 8,079; hart 4
  3 (1), 8,316.
* ``top_trace_rcv`` passes: the stimulus's 412 rollbacks; 19 windows, all complete, 356
  segments, 515,893 items; 299 rollback records traced as trap items (harts 1 to 4: 66, 75, 74,
  84; the program takes no other trap), each equal to its record.
* ``top_trace_dbg`` passes: 7 windows, none full, all complete, 49 segments, 27,771 items;
  traced exceptions on every hart (control core 55, compute harts 4 to 8).
* The new tests fail on a copy of the RTL changed for the purpose (not kept; each change run
  alone, seed 1): with the record that matches a stop trigger left out of the trace (the stop
  applied one record early), ``top_trace_trig_mem`` counts 36 coverage faults
  (``top_trace_trig`` 44); with the load and store triggers compared with the pc instead of
  the data address, 14 coverage faults and no traced instruction of hart 2; with their
  TRIG_MASK not applied (an exact address compare), no traced instruction of any compute hart
  (19,660 coverage faults); with the discontinuity check skipped when the next item is a trap,
  ``top_trace_rcv`` fails at hart 1's first rollback (cycle 21,545): the trap reconstructed at
  the successor of the last record, 0x8000014a, instead of the checkpoint PC 0x80000148; with
  the discontinuity check of an instruction that is no branch, jump or uninferable
  discontinuity removed, ``top_trace_dbg`` fails, first in the control core's own window
  (halt, abstract accesses, steps): 7 segments differ from the records, 1,319 coverage faults,
  3 decode errors.

Lookup-port turn, exclusive-access errors and restarts, atomics killed at W, trace RAM overload
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tests that reach what the tests of the sections above leave out: the I-cache lookup port free
only in single cycles, the errors, device segments, placed restarts and debug traffic of the
exclusive accesses, AMOs and SCs killed at W, and an overloaded trace RAM sink with the frames'
timestamps checked against the timer.

* ``fe_fair`` (unit test of ``idscp_fe_top``, server-main; bench ``dv/unit/fe_fair``): the
  front-end chapter's lookup-port turn (Fetch thread select, Port turns) with the port's ready
  high in every second cycle only, the pattern that ``top_ic_fair`` cannot make with refills.
  The bench answers every lookup of a ready cycle with a hit one cycle later and every ITCM
  request at once, ``TcmRspLatency`` cycles later, with two NOPs a block, and pops one head per
  cycle round-robin as issue does. Hart 2 (ITCM) and hart 3 (cacheable) each run a jump to
  itself that the front end does not predict (the bench pops the head and redirects the hart to
  its PC in the same cycle), so both always want their port; hart 4 runs straight-line NOPs in
  cacheable memory. Hart 2's ITCM fetch is selected in every not-ready cycle, so one round-robin
  pointer for both ports would stand at hart 3 in every ready cycle. Checks per window of 4,000
  cycles: hart 4 pops at least 362 heads (a waiting hart gets the turn after at most N - 1 = 3
  others, each held at most 1 + 2 cycles: a lookup within 12 cycles; two instructions a block; a
  pop within N cycles: 2 heads per 22 cycles), harts 2 and 3 at least one, hart 2's ITCM fetches
  at least 1,000; hart 4's heads consecutive NOPs from its start; lookups only from harts 3 and 4
  and ITCM fetches only from hart 2. Result (``make test TESTS=fe_fair``, seed 1): pass; per
  window hart 4 pops 2,000 heads and harts 2 and 3 1,000 each; the ready cycles' lookups go
  1,000 to hart 3 and 1,000 to hart 4. On a copy of the RTL outside the repository whose front
  end gives no lookup turn (``ic_wait`` tied to 0 in ``idscp_fe_top``, so that the fetch
  pointer alone serves both ports) the test fails: hart 4 pops no head in any window (2 in all,
  in the warm-up cycles) and hart 3 takes all 2,000 lookups of each window.
* ``top_excl_timeout`` (server-main, hart 1; ``excl_test.h`` case 9): the firmware sets TIMEOUT
  to 300; the AXI memory accepts the reads and writes of one doubleword and never answers them,
  and the writes only of two more (their reads answered EXOKAY; the agent's write-silent ranges,
  ``add_silent_writes``). An LR and an AMO whose exclusive reads time out, an SC (after its LR)
  and an AMO whose exclusive writes time out: LR cause 5, SC and AMO cause 7, mtval the address,
  no rd, no AMO retry (D-cache chapter, Exclusive accesses, error table); the AXI manager's record
  of each (cause 3, bit 3 for the writes, source ``MEM_SRC_UNC``, hart 1, the address) and the
  hart's ID in the timed-out ID table (XTAB one entry), checked by the firmware, which then
  retires the table: a read of XTAB accepted in the cycle after the retire command may still
  show the entry (AXI chapter: the command takes effect at the end of that cycle and a read shows
  the state of its acceptance cycle), the next read shows none. Checked by the bench: one
  exclusive read per access, no exclusive write answered, four transactions held unanswered,
  the answered words unchanged. Result: pass.
* ``top_excl_device`` (server-main, hart 1; case 10): segment 13 mapped device, open to the
  compute harts and exclusive-capable; 8 LR/SC increments and 8 AMOADD.W of two words, with two
  competing writes of the AXI memory after exclusive reads of the LR/SC word. Every exclusive read
  and write to the segment carries AxCACHE 4'b0000 (AXI chapter's AxCACHE table); the SC fails
  exactly twice and is retried; 10 exclusive reads and writes of the LR/SC word, 8 of the AMO
  word, 16 writes answered EXOKAY; the words exact. Two runs (timing profiles 0 and 1). Result:
  pass.
* ``top_excl_amo_restart`` (server-main; case 11): the AXI memory holds the exclusive read of an
  AMOADD.W of hart 1 (a silent range); once the agent has it, the bench sets the hart's mark word,
  the firmware restarts hart 1, and after the restart pulse the bench answers the held read (old
  epoch). Expected (D-cache chapter, Restart and epoch): no completion of the AMO, no exclusive
  write before the restart nor with the cancelled read's ID, the word unchanged, the restart
  without a quiesce time-out (firmware); after the restart the hart's AMO adds 0x21: two exclusive
  reads, one exclusive write, EXOKAY, one restart. Result: pass (read held from cycle 17,248,
  restart pulse at 17,364).
* ``top_excl_dtcm_sc`` (server-main, hart 1; case 12): an LR.W of a DTCM word, then an LR.W and a
  successful SC.W of a word of segment 10, then an SC.W to the DTCM word; again after a second
  LR.W of the DTCM word, with an SC.W to segment 10 without a reservation (no bus access). Both
  SCs to the DTCM return 1 and write nothing although the TCM subsystem's reservation still holds
  the word (D-cache chapter, response table note 3 and Local reservation; A extension: every SC
  ends the reservation); an LR/SC pair to the DTCM alone then succeeds. One exclusive read and
  write of the segment-10 word. Two runs (timing profiles 0 and 1). Result: pass.
* ``top_excl_latency`` (server-main, hart 1; case 13): the AXI memory in its streaming mode (first
  R beat 20 cycles after AR, no back-pressure); 16 LR/SC increments, 16 AMOADD.W and an empty
  loop timed by mcycle. Figures: cycles per LR/SC pair and per AMO, the empty loop's share taken
  out; bound 75 cycles each (the D-cache chapter's estimate, about 2 x 30 and 60 cycles, plus a
  quarter). Result: pass, 62 cycles per LR/SC pair and 55 per AMO.
* ``top_excl_sba`` (server-main, the counters of ``top_excl_count`` on harts 1..4, timing
  profile 1): while the harts count, the bench drives the debug module's system bus without
  pause, a word write to a scratch word in the line of a counter (segments 10 and 12), its read
  back and a read of the counter. Every access without error, every read-back equal to the
  value written, the counter reads never decreasing nor above the final count, and the checks of
  ``top_excl_count`` (exact counters, every value once, one EXOKAY write per SC success and AMO).
  Result: pass, 139 rounds (417 system-bus accesses) during the run, 19 SC failures of 192
  LR/SC increments.
* ``top_fw_kill_trig``, ``top_fw_kill_amo``, ``top_fw_kill_sc`` (server-main, bringup-min;
  programs ``dbg_cc`` and ``dbg_cmp``, ``dbg_amo_cmp``, ``dbg_sc_cmp``: the service loop's
  heartbeat store a ``sw``, an AMOSWAP.W, or an SC.W after an LR.W of the heartbeat word through
  another register): the kills of ``top_fw_kill`` (store trigger with action halt, interrupt,
  the fault taken with one firewall event, register-file parity stop) after a kill by a store
  trigger with action exception, for both firewall targets on every compute hart. Expected for
  the trigger (pipeline chapter, Commit and Debug: the breakpoint is an exception found before the
  LSU, answered with commit 0): a trap of cause 3 at the store, mepc the store, mtval the target,
  no firewall event; then the handler returns to the store. An AMO or SC to the ITCM or the
  private window faults like a store with a firewall event (D-cache chapter, access table and its
  note 2, whatever the reservation), and killed at W raises nothing. Counted per hart: 2 kills by
  the exception trigger, 2 by a debug entry, 2 by an interrupt, 1 by a parity stop, 2 faults
  taken; firewall events equal the faults (hart and address), no TCM firewall event. Result: all
  three pass in both configurations.
* ``top_trace_ram_drop`` (server-main; firmware ``trace_boot_4``, compute program
  ``trace_jr_cmp``, linked by ``link_cmp_itcm_ext.ld``): harts 1 and 2 from the ITCM and harts 3
  and 4 from cacheable memory run loops of six indirect jumps, each in a fetch block of its own
  (every jump predicted, a packet for most instructions), traced with full addresses, a
  timestamp in every frame and a start packet after every 2 packets, into the trace RAM in stop
  mode; the AXI memory at a fixed latency of 10 cycles. Run 1 the same programs untraced. Checks
  (trace chapter, Drop and resynchronisation, Frames, Throughput and latency): drops counted,
  TR_STATUS.lost marking compute harts only and every hart whose trace_lost packet is in the RAM,
  trace_lost support packets, the decoder starting again after each and every segment matching the
  retire records; the traced run's records at the same relative cycles as the untraced run's;
  timestamps strictly increasing in frame order, inside the traced interval, and each start
  packet's timestamp between a record of its hart at its address plus 5 cycles and the next
  record plus 5 and 60 cycles (four packets a FIFO, five harts, three words a frame), with
  mtime taken as the retire monitor's cycle count (interrupt controller chapter: 0 at reset, one
  count per cycle; the integration chapter's reset release two edges after the monitor's first
  count: mtime is the monitor's count less 2) within one cycle. Result: pass; 9,920 packets
  dropped, TR_STATUS.lost 0x1a, 89 trace_lost packets in the 1,024 words and 93 segments, all
  matching; 156 start packets placed by their timestamps; every hart's records at the same
  relative cycles traced and untraced.

Bit manipulation on the compute harts (Zba, Zbb, Zbc, Zbs)
----------------------------------------------------------

The RV32 instructions of the RISC-V Bit-Manipulation ISA-extensions 1.0.0 (compute pipeline
chapter, Bit manipulation): with ``zb_ext`` (server-main) they execute, the X-stage ones at
result distance 1 and the carry-less multiplies in the two-stage multiplier at distance 2, and
misa reads B; without it (bring-up) every encoding is an illegal instruction (cause 2, mtval the
instruction bits). Expected values come from the reference model (``dv/ref/idscp_ref_zb.sv``,
written from the specification, used by ``idscp_ref_hart`` where the configuration has
``zb_ext``), from Spike (``--isa=rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs`` in server-main,
without the extensions in bring-up) and from values worked out by hand.

.. list-table::
   :header-rows: 1

   * - Test (configurations)
     - What it checks
   * - ``ref_zb`` (server-main, bringup-min; no design)
     - The model alone: 55 results of the operations worked out from the specification (shNadd
       wrapping, clz and ctz of 0, cpop of 0 and all ones, signed and unsigned min and max,
       rotates by 0, 1, 4 and 31 and by rs2 32 and all ones, orc.b, rev8, the carry-less square
       of 0x12345678, clmul of all ones, the single-bit instructions at indexes 0, 16, 30 and 31
       and by rs2 32, 63 and all ones); the
       decoding of the 32 encodings, of 11 encodings beside them and of 4 base instructions
       (none a Zb instruction); the model against Spike
       record by record (pc, instruction, destination and value, memory access) on hart 1 of
       ``zb_ops`` and ``zb_trap`` (server-main: 12,691 and 731 records, 5,941 and 33 of them Zb
       instructions, 38 traps) and on harts 1 and 2 of ``zb_trap_2`` (bring-up: 71 traps each).
       ``ref_iss`` ``test_cmp`` reads misa with bit B in server-main.
   * - ``cmp_zb`` (server-main, bringup-min; compute-core bench)
     - Phase 1 (server-main): hart 1 alone from the ITCM, ideal responders, dependent chains of
       16 ADD, X-stage Zb, MUL and carry-less instructions: the Zb chain's retire span equals
       the ADD chain's, the carry-less chain's the MUL chain's and is at least 30 cycles (result
       distances 1 and 2). Phase 2: every instruction on pairs of 12 edge values and every
       producer and consumer at distances 1, 2 and 4 (rs1 and rs2), carry-less multiplies
       followed by every integer multiply on negative and positive operands, by stores,
       branches, address computations and loads, results to x0; every hart at once, code in
       external memory, random TCM grants, memory latency 1..30, back-pressure; bring-up: one
       cause-2 trap per Zb instruction, server-main none. Phase 3: the same with even harts from
       the ITCM. Phase 4: a restart of hart 1 during a loop of dependent carry-less multiplies
       and divides while the other harts run (they keep retiring). Every record against the
       model; final memory image; no error event.
   * - ``cmp_rand_zb`` (server-main; compute-core bench)
     - The random generator of ``cmp_random`` (``idscp_cmp_prog_gen``) with a third of its
       straight-line slots Zb instructions, four in ten followed at once by a Zb, ALU or multiply
       consumer of the result; the five phases of ``cmp_random`` (one, two and four harts, ITCM
       and external code, random TCM grants, memory latency 1..30, back-pressure). Every record
       against the model, final memory image. With the Zb share 0 the generator draws the
       streams of ``cmp_random`` unchanged.
   * - ``top_zb`` (server-main)
     - ``zb_ops.S``: every instruction on the 16 x 16 edge-value matrix, the unary and immediate
       forms at shift amounts 0, 1, 15, 16, 31, dependent pairs from X, M and W, carry-less
       multiplies followed by dependent ALU, Zb, carry-less and integer multiplies, stores,
       loads, branches and address computations, and the program's own checks of hand-worked
       values. Hart 1 alone (AXI latency 20..60), then harts 1..4 at once twice (AXI profiles 0
       and 1). Every record against the model and Spike; verdicts, result words, the stacks.
   * - ``top_zb_trap`` (server-main, bringup-min)
     - ``zb_trap.S`` on every compute hart: the 33 Zb instructions (they execute where misa
       has B, else trap) and 38 encodings beside them that trap in both configurations (shift
       amount bit 5, RV64 forms of rev8, zext.h, clzw, add.uw, slli.uw, unused unary selectors,
       pack, packh, brev8, zip, unzip, xperm4, xperm8, unused function codes); the handler checks
       mcause and mtval; the bench counts 38 traps per hart in server-main, 71 in bring-up, no
       interrupt. Two runs, AXI profiles 0 and 1; records against the model and Spike.
   * - ``top_rand_zb`` (server-main)
     - ``gen_rand_prog.py --zb`` (seeds 21, 22, 23): about 3 in 10 straight-code slots are Zb
       instructions, on edge operands or in chains used at once. Hart 1 from the ITCM, hart 1
       from external memory, harts 1..4 at once with traps and the AXI error ranges of
       ``top_rand_mt``, and again with timer and software interrupts (``--irq``, seed 24);
       records against the model and Spike (interrupt handlers with the model only); DTCM areas
       read back. Without ``--zb`` the generator gives the same programs as before.
   * - ``top_ipc_clmul`` (server-main)
     - ``crc_clmul.c``: CRC-32 (polynomial 0x04C11DB7 reflected) by Barrett reduction with clmul
       and clmulr, eight instructions per word, from cache, one hart alone and harts 1..4 at
       once; each hart's buffer CRC against a bitwise computation in the bench, the check value
       of "123456789" (0xCBF43926). Prints the IPC of the steady-state window (passes 2 to 7,
       the architecture's measurement) and the bytes per cycle (IPC times bytes loaded per
       instruction between the markers). A figure beside the table-driven loop; no target.

Results (``make test TESTS="ref_zb cmp_zb cmp_rand_zb cmp_directed cmp_random top_zb
top_zb_trap top_rand_zb top_ipc_clmul"``, seed 1, this revision): all pass in every
configuration listed; ``top_rand_zb``'s interrupt run takes 30 to 59 interrupts per compute
hart.
``top_ipc_clmul``: 1 hart IPC 0.720, 0.356 bytes/cycle (3,103 instructions in 4,311 cycles);
4 harts IPC 1.000, 0.495 bytes/cycle (12,394 instructions in 12,396 cycles). ``cmp_zb`` phase
1: the ADD and Zb chains of 16 retire in 19 cycles each, the MUL and carry-less chains in 30;
bring-up phase 2: 1,348 cause-2 traps per hart, one per Zb instruction. On the RTL before the
multiplier's integer partial products were put on signed wires, ``top_zb``, ``top_rand_zb``,
``cmp_zb`` and ``cmp_directed`` failed in server-main: with ``zb_ext`` MULH and MULHSU gave
wrong results when an operand's upper half was negative (``mulh x7, s4, t0`` of ``zb_ops``
after ``clmulh t0, s4, s5``: 0x5EDD161E, model and Spike 0xE99B119A), because the integer
products were selected beside the carry-less ones in one conditional expression whose unsigned
operand made the signed 17 x 17 products unsigned. ``ref_zb`` was checked for sensitivity by
four one-line faults in the model (clmulr's bit slice, clz of zero, zext.h with any rs2, min
compared unsigned): each made it fail in both configurations. On copies of the RTL with one-line
faults, ``cmp_zb`` fails in server-main with clmulr taking product bits [63:32] (first record:
clmulr 0x2AAAAAAA expected, 0x15555555 computed), and ``top_zb_trap`` fails in server-main with
the zext.h decode accepting any rs2 (``pack t0, a0, a1`` executes instead of trapping); both
pass in bring-up, which has no such logic.

Performance monitors (Zihpm with the counter-overflow interrupt)
----------------------------------------------------------------

The counters of the compute pipeline chapter (section Performance monitors) and of the control
core chapter (section Performance monitors), server-main only (``zihpm``): mcycle, minstret,
mhpmcounter3..10 with mhpmevent(h) and mcountinhibit, the events of the chapter's table, the
overflow bit and mip.LCOFIP, and the per-hart windows of the compute-core register block
(register chapter). Expected values come from the RISC-V privileged specification (Zicntr,
Zihpm, Sscofpmf), from the chapters' event definitions applied to the test programs, and from
the reference model (``dv/ref/idscp_ref_hpm.sv``, used by ``idscp_ref_hart`` where the
configuration has ``zihpm``): it keeps the legal values of every register, counts minstret
exactly (mcountinhibit.IR stops it; a write of mcountinhibit governs the writing instruction's
own retire), and knows a counter's value only while the counter cannot count (inhibited, MINH,
or an event that counts nothing) since a write made at least two instructions after it stopped;
every other counter read, mip and mhpmeventh with an unknown OF bit are adopted from the design.
A control-core store into a compute hart's window ends the model's prediction of that hart's
counters. The programs read counters into memory and never branch on them; each test checks
the values the programs leave against values it computes, exact where the program fixes the
count and bounded from both sides, with the reason, where the count depends on timing that the
specification leaves open.

The retire scoreboard compares counter reads with Spike as the compute pipeline chapter's
section Instruction-set simulator comparison states (``idscp_top_counter_mask``): the read data
of mcycle(h), cycle(h), mhpmcounter3..10(h) and hpmcounter3..10(h), and mip bit 13, is not
compared, and neither is any value computed from it (a mask bit per register and per memory
byte, carried through the data flow); minstret(h) and instret(h) are compared while the model's
mcountinhibit.IR is clear, the low half with the count of Spike's boot-ROM records added until the
program writes minstret (Spike's instret counts them). No other CSR is masked. The Spike logs of
the performance-monitor programs are made with the ISA string ``SPIKE_ISA_HPM`` of
``dv/tests/cases/hpm_programs.mk``: the server-main compute ISA with Zicntr, Zihpm and
Sscofpmf, so that Spike executes every counter CSR access of the programs.

.. list-table::
   :header-rows: 1

   * - Test (configurations)
     - What it checks
   * - ``top_hpm_count`` (server-main)
     - ``hpm_count.S`` on hart 1 from cacheable external memory, prefetcher off, AXI reads after
       exactly 20 cycles, writes after 20; nine counting windows opened and closed by
       mcountinhibit, eight events each. Exact: minstret (body + 5 in every window); D-cache
       accesses and misses of 16 loads to 16 cold lines (16, 16) and again (16, 0); none for
       stores, DTCM and device loads; no MSHR-full cycle (one hart, no prefetch), no TCM loss
       (DTCM bank 1, which no other master uses), no fast-page wait, no corrected error, no
       store-buffer-full cycle for 4 stores; 2 mispredicts in the fourth pass of a loop whose
       branch history three passes trained (the loop exit, the pass branch's fall-through);
       2 mispredicts for a call from a cold block to a routine whose return is not in the BTB,
       1 for the second call from another cold block (each call three instructions after the
       opening write); a cold JAL right after the opening write does not count and one right
       after the closing write does (a jump right after a write of mcountinhibit follows the
       setting before it). Bounded: I-cache misses of a cold 16-line routine (16..20: the lines
       fetched around it) and of the warm one (0..4), I-cache accesses (4 to 5 per line plus
       12), fetch-buffer empty cycles (at least 10 per I-cache miss), issue hazards (at
       least one per load or multiply result used at once; at most the cycles without issue),
       store-buffer-full cycles of 24 device stores (at least 1, also counted as hazards),
       mcycle (between the instruction count and the cycles between the window's markers at the
       retire interface). Records against the model and Spike, counter reads masked.
   * - ``top_hpm_count4`` (server-main)
     - ``hpm_count.S`` on harts 1..4 at once (each with its own lines, words and records):
       every event counts for its own hart, so per hart exactly minstret, the D-cache
       accesses and misses (16, 16; 16, 0), no TCM loss, fast-page wait or corrected error, and
       the mispredicts of cold calls (per-hart BTB and return stack: 2, 1); bounded where the
       harts share a unit or interleave: W2's mispredicts (shared gshare counters: 0 to 25),
       MSHR-full cycles (each hart may want two entries, its finishing fill behind the early
       restart and its next miss), I-cache misses of the shared routine (at most 20 per hart,
       at least 16 over all harts), store-buffer-full cycles of the device stores (at least 1
       per hart), the window edges (W7 0 or 1, W8 1 or 2). Records against the model and
       Spike.
   * - ``top_hpm_csr`` (server-main)
     - ``hpm_csr.S`` on hart 1: 155 result words against the chapter: legal values of
       mcountinhibit (0x7FD), mhpmevent3 (EVENT[3:0]), mhpmevent3h (OF, MINH), counters and
       events 11..31 (read 0, writes ignored); written counters, mcycle and minstret held while
       inhibited; each of CY, IR and HPM3..10 stopping its counter alone while the others count
       5 D-cache accesses (minstret: the write that starts it counts, the one that stops it
       does not); events 0, 13, 15, a miss count of cached lines, TCM losses and MINH counting
       nothing; carries into mhpmcounter3h, mcycleh and minstreth; a wrap from 2^64 - 3 setting
       OF and LCOFIP, both cleared by software; the overflow interrupt (cause 0x8000000D) taken
       with LCOFIE and MIE, pending with MIE clear and taken when MIE is set, the handler
       clearing OF; a WFI woken by an overflow with MIE clear. Records against the model (the
       interrupts offered at the design's boundary), not Spike (its legal values differ).
   * - ``top_hpm_window`` (server-main)
     - ``hpm_win_cc.c`` with ``hpm_win_cmp.c`` on harts 1..4 (``hpm_win_test.h``): each window
       shows its own hart's values; window reads of the running mcycle and minstret lie strictly
       between the hart's own reads before its acknowledge and after the firmware's next
       command; counter 4, its event and mcountinhibit set through the window count the hart's
       5 D-cache accesses from the written value; a byte write changes one byte; OVERFLOW shows
       the OF bit of a wrapped counter and LCOFIP, and clears with OF cleared through the
       window. Through the AXI subordinate: the final values, a write refused with an error
       (the value unchanged), errors for an unassigned offset and for the window of hart 5.
       Records against the model.
   * - ``top_hpm_events`` (server-main)
     - ``hpm_ev_cc.c`` with ``hpm_ev_cmp.c`` on hart 1 (``hpm_ev_test.h``), the events that
       need the control core: corrected errors for two loads of each of 3 DTCM words whose
       write the firmware's error injection gave a single-bit error (the scrubber is off at
       reset, so each read is corrected and presents one event): the counter equals the events
       of DTCM bank 1 with hart 1 that a probe counts at the EMU's port, 6 to 12 (a load
       replayed by the pipeline reads its word again), with no TCM loss and no D-cache access;
       TCM
       arbitration losses of 32 loads of DTCM bank 1 while the firmware's byte stores
       (read-modify-writes) keep the bank busy (at least 1, at most 18 per load: the
       anti-starvation limit of 16 cycles and one read-modify-write); fast-page waits of a pop
       of the empty queue that the firmware answers after a delay loop of 100 iterations (at
       least 100, at most the window's cycles), none for a pop of a word already queued, the
       popped words the pushed ones. Records against the model.
   * - ``top_hpm_cc`` (server-main)
     - ``hpm_cc.c`` on the control core alone: minstret across writes that set and clear IR
       (+1 each); legal values (mhpmevent3h keeps OF, MINH and UINH; mcounteren bits 3..10
       read 0); one window of a 12-iteration backward loop and four taken forward branches: 5
       mispredicts, 5 with UINH, 0 with MINH, 0 D-cache accesses, fast-page waits, TCM losses
       and corrected errors, minstret 38; a wrap of counter 3 setting OF and LCOFIP; three
       upsets by the probes (one copy of counter 3's and counter 4's count and of the inhibit
       register inverted for one cycle): counter 3 keeps its value, mhpmevent3 its setting,
       counter 4 counts each upset once as a corrected error, mvoterr grows by one per upset;
       the overflow interrupt of counter 5 (LCOFIE and MIE set) taken once with mcause
       0x8000000D, its handler clearing OF. Records against the model.
   * - ``top_hpm_off`` (bringup-min)
     - ``hpm_off.S`` on hart 1: ten accesses of performance-monitor CSRs (mhpmcounter3 read and
       write, mhpmevent3, mcountinhibit read and write, mhpmevent3h, hpmcounter3,
       mhpmcounter10h, mhpmcounter31, hpmcounter31h) each take an illegal-instruction trap with
       mtval the instruction bits; mie bit 13 stays 0. Records against the model (without
       ``zihpm`` its hart has none of these CSRs).
   * - ``top_rand_cmp``, ``top_rand_mt``, ``top_rand_zb``, ``top_rand_cc`` (server-main)
     - The random programs with the counter masks in the scoreboard and the model's performance
       monitors: the compute programs, which read no counter, still compare with the model and
       Spike record by record; the control-core programs read and write minstret and mcycle
       (compared with the model: minstret exact, mcycle adopted).
   * - ``ref_hpm`` (server-main, bringup-min; no design)
     - The model alone: legal values of both kinds of hart, when a counter's value, its OF bit
       and mcycle are known, the events that count nothing on the control core, UINH and MINH,
       IR, a window write; the compute-hart model against Spike's logs of ``hpm_count`` and
       ``hpm_csr`` record by record (minstret with Spike's boot-ROM records added: 18 and 25
       reads). Bring-up: no performance-monitor register exists, mie bit 13 is not writable.

Results (``make test TESTS="ref_hpm top_hpm top_rand_cmp top_rand_mt top_rand_zb top_rand_cc
top_zb"``, seed 1, this revision): all pass in every configuration listed. ``top_hpm_count``,
hart 1: W0 16 D-cache accesses and 16 misses in 627 cycles, W2 2 mispredicts, W3 18 I-cache
misses, 84 accesses and 519 fetch-buffer empty cycles for the 16-line routine, W5 45 hazard
cycles, W6 286 store-buffer-full cycles for 24 device stores; 306 counter reads masked and 18
minstret reads compared with Spike. ``top_hpm_count4``: 9 to 20 MSHR-full cycles per hart in
W0, 19 I-cache misses per hart in W3. ``top_hpm_events``: 8 corrected errors for 6 loads (two
loads read their word twice), 19 TCM losses in a 263-cycle window, 1,023 fast-page wait cycles
in 1,041. ``top_hpm_csr`` checks 155 words, ``top_hpm_window`` 105 values, ``top_hpm_cc`` 36. On
the RTL before the control core's minstret followed a write of mcountinhibit from the write's
own cycle, ``top_hpm_cc`` failed: minstret grew by 2 across the write that sets IR and by 0
across the one that clears it (1 and 1 by the rule, on the compute harts and in Spike).

Recovery unit (top_rcv_*)
-------------------------

Checkpoint and rollback of the compute harts (recovery unit chapter; ``Cfg.recovery``,
server-main). Expected values come from the reference model and from Spike, followed through
every rollback by the retire scoreboard (``dv/top/idscp_top_retire_sb.sv`` with the undo journal
``dv/top/idscp_top_rcv_journal.sv``): before each record of a compute hart the journal keeps the
model's architectural state (the counters excepted, which a rollback does not restore), the
hart's position in its Spike log and the bytes that the record's store overwrites in the model
memory. A rollback record (``rollback`` = 1: ``pc`` the checkpoint PC, ``cause`` the trigger
code, ``tval`` = D) drops the hart's last D records: the model, the model memory and the Spike
position return to the state before the first of them, whose PC must be the record's; the
reservation is cleared; the next record is compared as the re-execution of the first dropped
one. Every rollback must undo at most L - 4 register writes and S - 4 stores (L =
``rcv_log_entries``, S = L / 2: a commit point is declared when at most five entries are
free). This runs in every top-level test of a configuration with the recovery unit, so the
other top-level tests of server-main run with checkpointing on. The CRC32 results are checked
against a bitwise CRC32 of the hart's buffer computed in the bench from the specification's
polynomial (IEEE 802.3, reflected 0xEDB88320). The firmware ``cc_rcv`` performs the
private-segment writes and reads that the bench asks for through mailbox command words
(``dv/tests/cases/rcv_test.h``: ROLLBACK commands, injections, recovery and watchdog registers)
and restarts an escalated hart through the context queue. The probes
(``dv/unit/top_rcv/idscp_top_rcv_probes.svh``) count the EMU events of the recovery unit, the
control core's EMU interrupt, the AXI manager's reads and writes by address and data, the
ROLLBACK pulses (latency), the commit points declared and the rollbacks that waited for a
commit in progress; two stimuli force read port A of hart 1's register file to report parity
errors (right after an access until the rollback; permanently).

.. list-table::
   :header-rows: 1

   * - Test (server-main)
     - What it checks
   * - ``top_rcv_parity``
     - A register-file parity error in the middle of each hart's CRC32 loop (``rcv_crc``, harts
       1..4; the injection of hart h armed at the start of a pass, on data bits 0, 4, 17, 31 and
       the parity bit): one rollback record of trigger 1 per hart and no stop; its corrected EMU
       event with the hart, the checkpoint PC and the trigger code; the firmware takes the four
       records (the last with hart 4 and its checkpoint PC); every later record against the
       model and Spike (the registers and CSRs after the rollback are the checkpoint's); every
       buffer CRC32 exact.
   * - ``top_rcv_escalate``
     - The same parity error twice before a commit: a permanent parity fault of hart 1's
       register file (every read on port A) during its CRC32 loop. One rollback record of
       trigger 1, then the escalation: an uncorrected recovery event (hart 1, the same
       checkpoint PC, trigger 1), no record of hart 1 and rc_status not running until its
       restart, the control core's EMU interrupt after the event; the firmware restarts hart 1
       through the context queue once, and the rerun's CRC32 is exact; the other harts are not
       rolled back.
   * - ``top_rcv_rc4``
     - ROLLBACK commands at random points (300..2,500 cycles apart, random hart masks, fixed
       seed) of four harts running 32 CRC32 passes, a hart only once it has retired L records
       since its last rollback (a commit point lies between, so no command may escalate): one
       rollback record of trigger 4 per command and hart, each with its EMU event, no
       escalation, records against the model and Spike,
       every CRC32 exact. Figures: rollback latency from the ROLLBACK pulse to the rollback
       record, from the record to the first retire at the checkpoint PC and from the kill to
       the unit's resume redirect (the restore), which must stay within the architecture's
       about 40 cycles. Rollbacks during a commit in progress are counted.
   * - ``top_rcv_wb``
     - As ``top_rcv_rc4`` (ROLLBACK commands at random points of four harts running 32 CRC32
       passes) with the firmware ``cc_rcv_wb``: segment 8, the program's code and data, is
       cacheable write-back, and after the harts are done the firmware runs the flush-all
       command and waits for busy = 0. Every data store is held, released into the store buffer
       and updates the D-cache only: no store-buffer write reaches segment 8; write-back bursts
       of segment 8 seen (their form checked by the AXI scoreboard); the rollback records and
       events, the records against the model and Spike and the CRC32 results as in
       ``top_rcv_rc4``; after the flush-all the external memory equals the model's for every
       byte a retired store wrote, and every byte a write-back wrote holds the model's value.
   * - ``top_rcv_wdt``
     - The watchdog's stage-1 time-out of hart 1 (monitored, never a heartbeat) with
       RCV_WDT_ENABLE bit 1 set: two time-outs, two rollback records of trigger 3; with the bit
       cleared, a third time-out rolls nothing back; WDT STATUS shows each time-out; the
       unmonitored harts are not rolled back; records against the model and Spike, CRC32 exact.
   * - ``top_rcv_seq``
     - The commit points of the accesses that the chapter lists (``rcv_seq.S``, hart 1): an
       uncached load and store, a device load and store, an AMO, LR and SC on the DTCM, a FENCE
       after a store, FENCE.I, a CSR write, register-bus and fast-page loads and stores, WFI,
       and loads over a held store (the same word, a word over a held byte, a byte of a held
       word), each followed at once by a rollback (from the access's record on, read port A of
       the hart's register file forced to report a parity error until the rollback record: the
       first register read after the access rolls the hart back; after the WFI a ROLLBACK
       command, which wakes the hart), each access then
       followed by a CSR write (a commit point). Each rollback returns to the PC right after its
       access (nothing before it re-executed), but for the uncached and device stores, which are
       held stores (they enter the store buffer at commit): theirs return to the checkpoint
       before them (after the previous access's CSR write). No access is repeated: one AXI read and one write of each uncached
       and device address (a discarded held store is never performed), the AMO and SC words
       (read through the subordinate) equal to the model's; every value against the model.
       Last, a store into a line of segment 8 (write-through for this firmware), then
       ``cbo.clean``, ``cbo.flush`` and ``cbo.inval`` of that line (Zicbom, server-main's
       write-back D-cache), each followed by a rollback like the accesses above: each rolls
       back to the PC right after the operation (a commit point before it, its completion ends
       the interval), and the store is written once.
   * - ``top_rcv_hold``
     - Held stores (``rcv_hold.c``, harts 1 and 2, RCV_INTERVAL = 0): hart 1 stores a value
       into an external and a DTCM word and spins without a commit point; meanwhile the debug
       system bus reads 0 from both words and the AXI manager has written neither; a parity
       error (read port A forced, within the interval, which the chapter ends at 255 records)
       discards the stores, and the re-execution stores another value (its minstret,
       which the rollback does not restore) and commits. No AXI write ever carries the first
       value and one carries the second; no load of hart 2 returned the first value; hart 2
       ends with the second; the rollback undid the whole spin.
   * - ``top_rcv_full``
     - A full recovery buffer (``rcv_full.S``, hart 1, RCV_INTERVAL = 0: runs of 96 register
       writes and of 48 stores, loads of the stores): ROLLBACK commands at random points (150
       to 900 cycles apart); every rollback within the L - 4 and S - 4 bounds, the longest ones
       over L / 2 register writes and over one store (only a full buffer ends such intervals);
       records against the model and Spike.
   * - ``top_rcv_poison``
     - ``err_load_4`` (loads answered SLVERR, DECERR and RUSER poison, a device load answered
       SLVERR, a store to the ITCM) on harts 1..4 with ROLLBACK commands at random points: every
       fault precise on its hart, as the model predicts from the same error ranges (no fault
       adopted); no rollback but the commands' (poison is not a trigger); the program's own
       checks of cause and mtval.
   * - ``top_rcv_dbg``
     - A debug halt of hart 2 in its CRC32 loop: every GPR read by abstract access equals the
       model's; a ROLLBACK command while halted is dropped (no rollback record while halted nor
       after the resume; the chapter drops triggers of a halted hart); a command after the resume
       rolls it back as usual. A restart of
       hart 3 after a rollback of it: RCV_STATUS[3] counts the rollback (1) and the restart
       clears the count (0); hart 3 reruns its program, CRC32 exact.
   * - ``top_rcv_rand``
     - ``gen_rand_prog.py --harts 4 --traps`` (seeds 21 and 22) on harts 1..4 under ``cc_rcv``,
       two AXI timing profiles, the error ranges of ``top_rand_mt``, ROLLBACK commands at
       random points (200..1,500 cycles apart, random masks of the running harts): one rollback
       record per command and hart, each with its EMU event; every record against the model and
       the hart's Spike log through the rollbacks (exceptions and SC outcomes as in
       ``top_rand_mt``); verdicts, result words, final external memory.
   * - ``top_rcv_csr``
     - The checkpoint CSR words (``rcv_csr.c``: the CRC32 passes of ``rcv_crc`` on harts 1..4
       with mscratch, mtvec, mepc, mie, mcause, mtval and mstatus.MPIE written first and read
       back after every pass). At the start of a pass of one hart (its MARK store; no CSR read
       before the pass ends) the probes (``idscp_top_rcv_csr_probes.svh``) invert bits by a
       one-cycle force, then a ROLLBACK command follows: (1) one bit of one CSR flop of each hart
       (mscratch, mtvec, mepc, mie): the CSRs after the rollback are the checkpoint's; (2) a CSR
       flop of each hart and one codeword bit of that CSR's copy word (mcause data bit, mtval
       check bit, mstatus MPIE bit, mscratch data bit): the corrected value is restored and a
       corrected event with syndrome 7 + 8 x word and the rollback's checkpoint PC is reported;
       (3) hart 4: mtvec's flop and two bits of the mscratch copy word: an escalation
       (uncorrected event, syndrome 0x330) after the rollback record, mtvec keeps the upset and
       mscratch its value (the restore writes no CSR), the firmware's one restart, the rerun
       right. Expected values from the model and Spike (which know no upset) and from the
       program's own compare; every rollback record with its event; no CSR read between an
       upset and its rollback; CRC32 results exact.
   * - ``top_rcv_csr_inj``
     - The error-injection registers of the checkpoint CSR words (Recovery unit chapter, sections
       State per hart, Error injection, Rollback, EMU events and Escalation; Error management unit
       chapter, section Registers (error injection block); register chapter, Error injection):
       INJ[7 + 3N + h - 1] of hart h (INJ[19..22], offsets 0x04C..0x058; K = 23), armed by the
       control-core firmware ``cc_rcv`` (written and read back); no error is planted any other
       way. ``rcv_csr_inj`` (``rcv_csr.c`` built with ``RCV_PASS_WRITE``): the passes of
       ``rcv_csr`` (two CRC32s of the buffer each) with one write of the hart's own checkpoint
       CSR word at the start of every pass, with the value the CSR holds (hart 1 ``csrs mstatus`` with MPIE: word 0; hart 2 mscratch: 6; hart 3 mepc: 3;
       hart 4 mtval: 5). Before the start, through the AXI subordinate: INJ[19..22] OKAY with 0,
       offset 0x05C SLVERR with RDATA 0 (without the four registers the steps below are not run,
       and the test fails). (1) On each hart, armed at a MARK store with one codeword bit (mstatus
       MIE, data bit 3; mscratch check bit 3, codeword bit 35; mepc data bit 17; mtval data bit
       26; bit_b another index, two clear) and read back armed: one write of the word in the next
       pass, after which the register reads armed clear with its other fields kept; a ROLLBACK
       command within that pass (no write of the word between its MARK store and the rollback
       record): the rollback record (trigger 4) and its event, a corrected event with syndrome
       7 + 8 x word and the rollback record's checkpoint PC, and the program's first read of the
       CSR after the rollback returns the value written. (2) Hart 4, mtval data bits 9 and 28 with
       two set: after the rollback record and its event one uncorrected event with syndrome 0x328
       and the record's PC, no corrected CSR-word event, the seven CSR flops of the hart after it
       the program's values (the restore wrote no CSR; a write would have put both flipped bits
       into mtval), no record and no cycle of rc_status running until the firmware's one restart
       through the context queue, the rerun right. (3) At the end: INJ[19..22] through the
       subordinate as the steps left them (armed clear), written by the firmware with values of
       their own and read back through the firmware and the subordinate, INJ[15..18] still 0,
       INJ[19..22] cleared, 0x05C SLVERR. Expected values from the chapters, the program's
       constants (computed in the test), the model and Spike through the rollbacks and the
       restart, and the program's own compare; every rollback record with its event, no other
       recovery or register-file event; the firmware's one escalation record and restart; CRC32
       results exact.
   * - ``top_rcv_ecc``
     - SECDED of the recovery log and the checkpoint file, with errors planted through the back
       door and through the recovery unit's error-injection registers (Error management unit
       chapter, section Registers (error injection block); Recovery unit chapter, section Error
       injection). ``rcv_ecc.S`` on harts 1..4 under ``cc_rcv``, each hart started alone by a RUN
       write so that its events meet no other hart's in the EMU bank; no Spike log: the program
       sleeps in three WFIs, which Spike ends only by an interrupt, until a ROLLBACK command wakes
       it at the checkpoint after the WFI. In the first (W0), after a commit that writes only the
       checkpoint PC, the control-core firmware arms the injection registers of a run
       (INJ[7 + N + h - 1], INJ[7 + 2N + h - 1], written and read back); the next log write is the
       one write of x10 before the second WFI (W1), whose commit reads that entry and writes
       checkpoint word 10, then word 0. A path word per run puts 1,500 nops after W0 (the firmware
       has then taken the W0 rollback's EMU record before the commit's event arrives) or none (the
       commit of W1 is then the first checkpoint write after W0). The probes
       (``dv/unit/top_rcv_ecc/idscp_top_rcv_ecc_probes.svh``) log the written x10 entry at the log
       RAM's write port and may flip codeword bits of it (back door) between the write and the
       commit's read; while the hart sleeps in W2 the test may flip bits of a checkpoint word
       that the next restore reads. Back door: hart 1 data bit 7 of the log entry, then data bit 20
       of checkpoint word 10; hart 2 check bit 3 of the log entry, then data bit 3 of word 0 (the
       checkpoint PC); hart 3 data bits 4 and 30 of the log entry; hart 4 data bits 1 and 22 of
       word 10. Injection registers, in the reruns after the escalations: hart 3 the log with data
       bit 13; hart 4 the log with data bits 6 and 25, then the checkpoint file with data bits 0
       and 31, then the checkpoint file with check bit 2 (codeword bit 34; the restore corrects
       the register it writes, not the stored word, so the restores of the wake-ups from W1 and
       W2 each report it). Checks: the injected
       codeword as written (the log entry at the RAM's write port, checkpoint words 10 and 0 after
       the commit through the back door: only the first write took the flip), the register read
       armed clear with its other fields kept after the commit; one corrected recovery event per
       single-bit error (syndrome [2:0] = 5 or 6, [7:3] the register number, addr a checkpoint PC:
       for the log the commit point committed or the one before it, which the chapter does not
       tell apart; for the checkpoint file the rollback record's PC), the EMU bank's record of a
       log error (source, severity, hart, address, syndrome) and the corrected count, the codeword
       of checkpoint word 10 and RCV_CKPT_PC after the commit, the PC of the first record after the
       restore, and x3..x31 as each restore wrote them (the program stores them after the
       wake-ups from W1 and W2) against the values the test computes from the program's
       constants; for a double-bit error one uncorrected recovery event (syndrome [2:0] = 0, [8] =
       1, for a checkpoint word [7:3] = 10; the commit's escalation presents no rollback record),
       no corrected SECDED event, no record and no cycle of rc_status running between the event and
       the firmware's restart through the context queue, the control core's EMU interrupt pending
       at or after the event, the bank's record; the restarted harts run the program again and
       their registers are right. Every rollback record has its corrected event; every record
       against the reference model; the firmware took four escalation records and made four
       restarts.
   * - ``top_ipc4``
     - With checkpointing on in server-main: the four-hart CRC32 figure and its target of 0.85
       aggregate IPC (Top level).

Results (``make test TESTS="top_rcv top_ipc4"``, seed 1, server-main, this revision, with the
write-back D-cache): ``top_rcv_parity``, ``top_rcv_rc4``, ``top_rcv_wdt``, ``top_rcv_seq``,
``top_rcv_hold``, ``top_rcv_full``, ``top_rcv_poison``, ``top_rcv_dbg``, ``top_rcv_rand``,
``top_rcv_escalate``, ``top_rcv_wb`` and ``top_ipc4`` pass; the figures below are the same as
before the write-back D-cache, and ``top_rcv_wb`` had 421 rollbacks (100 to 109 per hart), one
commit point per 16.0 to 16.1 records. Every record of every rollback test agrees with the model
and, where the program has a log, with Spike through the rollbacks: ``top_rcv_rc4`` 469
rollbacks (128 of them waited for a commit in progress), ``top_rcv_rand`` 230 in two runs,
``top_rcv_full`` 18 (at most 24 register writes and 10 stores undone). Figures:

* rollback latency (``top_rcv_rc4``, 469 rollbacks of four running harts): ROLLBACK pulse to
  rollback record mean 7.9, max 23 cycles; kill to the unit's resume redirect (the restore) 36
  cycles every time (limit 40); rollback record to the first retire at the checkpoint PC min 43,
  mean 44.1, max 50 cycles; pulse to first retire mean 52.0 cycles;
* commit rate: one commit point per 15.9 to 16.0 records in the CRC32 loops (``top_rcv_parity``,
  ``top_rcv_rc4``, ``top_rcv_wdt``: the default RCV_INTERVAL of L / 2 = 16 ends nearly every
  interval), 3.4 to 5.0 in the random programs (traps, CSR writes and parked accesses end most
  intervals) and 3.4 in ``rcv_full`` (RCV_INTERVAL = 0: a full buffer and the parked loads);
* ``top_ipc4`` with checkpointing on: 4-hart IPC 1.000 from cache (target 0.85: met), 0.811 with
  tables and buffers in the DTCM, the same figures as without the recovery unit.

``top_rcv_escalate`` checks the control core's EMU interrupt as the level it is (EMU chapter,
Interrupt and outputs): pending in the escalation record's cycle or raised after it. In the run
it was raised by the corrected record of the first rollback (cycle 128,794: pending from
128,797) and still high at the escalation 51 cycles later, whose uncorrected event replaces that
unread record of the same bank; it fell when the firmware took the record (129,612). (The
test's first version asked for a new rise after the escalation, which a level already high
cannot give.) The firmware's restart of the escalated hart completes by its quiesce (cycle
129,952, 1,107 cycles after the escalation, no quiesce time-out record); the hart then runs
again through the context queue and its CRC32 is exact. On earlier revisions of the unit these
tests also found: an escalated hart that kept the unit's busy flag high, so that only the quiesce
time-out completed its restart (``top_rcv_escalate``: an EMU quiesce time-out record of hart 1,
2,090 cycles after the escalation, firmware verdict 4), a store-buffer merge of a released held
store (assertion ``a_merge_onehot``, ``top_ipc4`` and every test with
stores), harts that never resumed after a rollback (the log occupancy left at 32 of 32 entries
after a discard, RCV_STATUS), a rollback record whose D counted an interval's records modulo 64
(``top_rcv_hold``: D = 19 after 275 records), and a ROLLBACK command to a halted hart dropped
where the chapter then said it waited (the chapter now drops it; ``top_rcv_dbg`` follows it).

``make test TESTS="top_rcv_ecc"`` (seed 1, server-main, this revision): passes, 190 checks.
Every corrected event of a log entry (back door and injection register) carried checkpoint PC
0x800019a6, an interval commit point between W0 and W1 (W1's point is 0x800019b2). The restore's
corrected event followed the rollback's by 14 cycles for word 10 (also for the injected check bit
2, at both wake-ups) and by 4 for word 0; a restore's escalation came 14 cycles after the
rollback's event; the firmware's restarts came 1,366 and 1,398 cycles after the log escalations
(back door, injection register) and 920 after each checkpoint escalation (cycles of the EMU's
event port). The injection registers read armed clear, their other fields kept, after the
commit. The bank's records read by the test had their valid bit already cleared by the
firmware, their fields kept. With three faults planted at once in a scratch copy of the RTL
(the commit writing the log entry's data uncorrected, the restore writing the checkpoint
word's data uncorrected, the commit's double-bit flag tied to 0) the test's earlier version
(back door only, 90 checks run) failed 18: ``ckpt_after_commit`` (checkpoint word 10 of hart 1
0x6d81b16dc9 for 0x7481b16d49), ``snapshot`` (x10 of hart 1 0x81b16dc9 after the first
restore), the retire scoreboard at the store of x10, ``ckpt_resume`` (hart 2 resumed at
0x800002a2 for 0x800002aa), ``log_ue_escalation`` (no uncorrected event of hart 3), then the
harts' verdicts; the present version was not run against planted faults.

``make test TESTS=top_rcv_csr_inj`` (seed 1, server-main, this revision): passes, 97 checks,
638,513 cycles from the boot release to the last retire (limit 1,200,000). A pass took 20,600 to
20,800 cycles (MARK store to MARK store); the firmware's arm and read-back ended 1,250 to 2,000
cycles after a MARK store, and the rollback record came 1,150 to 2,000 cycles after the next
one, so each injection was taken by the next pass's CSR write and read by the rollback within
that pass (checks ``inj_write``, ``rollback_in_pass``). The corrected CSR-word events (syndromes
0x07, 0x37, 0x1f, 0x2f) came 6 cycles after their rollback's event, the escalation (0x328) 4
cycles after it, the firmware's restart 930 cycles after the escalation. On the revision before
the checkpoint CSR words' injection registers (6074cc4, the test's files copied there) it fails:
INJ[19..22] answer SLVERR with RDATA 0 through the subordinate (check ``inj_block_csr``), so the
steps are not run (``inj_steps``); offset 0x05C answers SLVERR there as well. With two faults
planted at once in a scratch change of ``idscp_rcv_csr_ckpt`` (the injection always into word 0;
no corrected data bits written back in the restore's first cycle) it failed ``csr_readback``
(hart 1 read mstatus 0x1888, MIE set; the Spike and model compares as well), ``csr_ce_event`` of
harts 2, 3 and 4 (syndrome 0x07 for 0x37, 0x1f and 0x2f) and ``csr_ue_escalation`` (0x300 for
0x328), then the firmware's verdict (hart 1's result word).

Tests of release 1.0's behaviour that the recovery chapter changes in server-main follow it
there and keep what they tested (bringup-min, without the unit, is unchanged):

* ``cmp_directed``, phase "register-file parity stop and restart": the bench drives the
  compute-core register block port of ``idscp_cmp_core`` as the control core would. With
  ``Cfg.recovery`` it reads RCV_ENABLE (reset: bits 1..N) and clears bit 1 before the harts
  start; RCV_STATUS then shows hart 1 inactive and the others active, and the parity error stops
  hart 1 with its ERR_SRC_CMP_RF event as in the release. RCV_ENABLE is set again before the
  restart, after which hart 1 is active.
* ``top_fw_kill``: the debug-entry and interrupt kills run with checkpointing active from reset.
  Before the parity-stop case the control core, halted and redirected by the debugger, clears the
  hart's RCV_ENABLE bit (read back through the system bus), the hart is restarted (RCV_STATUS
  inactive) and, after its work loop, halted in its service loop again; the parity error stops it
  as in the release. The control core sets the bit again before the restart that follows the
  stop (RCV_STATUS active).
* ``top_emu``: the firmware checks RCV_ENABLE at its reset value and clears it before the harts'
  first start, so that the register-file injections stop them (checks 41 to 44 unchanged;
  RCV_STATUS inactive, check 48), and sets it again before the restart (RCV_STATUS active, check
  49; check 47 the register's value). Its code needs more than 4 KB, so it links with
  ``link_cc_emu.ld`` (ITCM below the compute program at 0x2000).
* ``runctl``: ROLLBACK in the model with ``Cfg.recovery`` (run controller section).

``make test TESTS="cmp_directed top_fw_kill runctl top_emu top_rcv_parity top_rcv_rc4"`` (seed
1, this revision): all nine runs pass (the first four in server-main and, where they run there,
bringup-min). Before these changes ``top_fw_kill`` failed in server-main on the parity case
(a rollback instead of the stop: records after the resume, the recovery unit's event), which
shows that the cases above depend on RCV_ENABLE.

Unit test ``rcv_stq`` (``dv/unit/rcv_stq``, server-main): the held-store queue of one hart
(recovery chapter, Held stores and the store buffer; Redundant-thread mode, Commit points, held
stores and the common checkpoint) against the bench's own model of its rules, every cycle for
40,000 cycles of random pushes, compares, commit points, discards and release back-pressure: the
oldest entry released only when closed, with its data; an own commit point closes every open
entry, the one pushed in its cycle included; the pair's registered commit point closes the
entries compared before its cycle, not one compared in its cycle; a discard keeps what a commit
point of its cycle closes; the M-stage lookup reports an overlap exactly when an entry holds a
common byte of the load's doubleword. The test fails when a rule's case was never made. It
passes at this revision and failed on the queue of the revision before the registered commit
point (the recovery chapter's Verification status).

Write-back D-cache (wb_dcache)
------------------------------

The write-back segments, eviction buffer, Zicbom, clean-all and flush-all commands, SECDED tag
word and scrubber of the D-cache chapter (section Write-back segments), the write-back bursts and
WUSER of the AXI chapter, the Zicbom decode of the compute pipeline chapter; server-main only
(``wb_dcache``; bring-up keeps the write-through cache, which the existing tests cover). Unit
tests run on the D-cache bench (``dv/dc``, top ``tb_dc_tests``, ``+test=dc_wb_<kind>``) with its
write-back model (``dv/dc/tb_dc_wb.svh``): the reference memory is the harts' view, in which a
store of a write-back segment is current from the cycle after its commit; a second memory stands
behind the fill port, which fills of write-back lines read and the write-back bursts write. The
fill port's responder takes the bursts and acknowledges each with its own latency, performing it
at the last beat or at the acknowledge. Bench checks in every test: each burst is four beats in
consecutive handshakes (no read request between them), source D-cache, hart and epoch 0, a tag
below ``EvbEntries``, at a line address of a write-back segment; at most ``EvbEntries`` bursts
unacknowledged; no second burst of a line before the first is acknowledged; no fill of a line
whose write-back is unacknowledged; every strobed byte of a burst is a value the byte held in the
reference memory (exactly the current one in the directed parts), WUSER only where a test
expects it; a store of a write-back segment never reaches the store-buffer port, and it counts
as unacknowledged (FENCE, ``idle_o``, later accesses of the hart) while the store buffer holds
an unacknowledged entry of its hart and doubleword; FENCE (DONE or completion) and cache-block
operations only with no write-back in flight that they wait for; ``dc_maint_busy_o`` high from
the cycle after a command until every write-back is acknowledged; loads against the reference
memory throughout; after each test's final flush-all every byte of the write-back segment in
memory equals the reference. The top-level tests use the firmware ``wb_cc.c`` (segments 12 and
13 write-back; flush-all through ``DC_CTRL[4]`` after the harts are done, busy polled on
``DC_CTRL[8]``), programs of ``wb_test.h``, random AXI latency with back-pressure on every
request channel and reordered, interleaved responses; the AXI scoreboard checks every write-back
burst's form, hart-0 ID and AxCACHE, and that a byte a burst wrote but no store wrote holds the
model's value; the reference hart model executes the three Zicbom instructions (no memory access
in the record; a store/AMO access fault outside the TCMs and external memory).

.. list-table::
   :header-rows: 1

   * - Test (configurations)
     - What it checks
   * - ``dc_wb_evict`` (server-main)
     - Both ways of a set dirty, a miss of a third line: one burst of a victim, all strobes, the
       exact line; the victim refilled from memory with its stores. With write acknowledges 150
       cycles late: the evicting miss completes before its victim's acknowledge, another hart's
       loads of a warm set answer DONE while the burst waits, a load of the victim's line parks
       and is filled only after the acknowledge. Three dirty victims in a row with slow
       acknowledges (the eviction buffer full). FENCE while the eviction buffer holds a
       write-back: a FENCE of a hart without stores parks and completes after the write-back's
       acknowledge; a FENCE parked behind its hart's held store, with an eviction pushed after
       it parked, completes after that eviction's acknowledge. Random loads and stores of every
       hart over three lines of two sets and over the pool, back-pressure on every port;
       flush-all and image.
   * - ``dc_wb_alloc`` (server-main)
     - Store misses of every size and offset: one partial burst with exactly the store's strobes
       and data, then one fill, requested after that burst's acknowledge with the store's
       doubleword critical, installed clean (loads DONE, a second store hits without a burst);
       the eight lines evicted whole. Another hart's load right behind a store miss sees the
       store. Every MSHR busy (held fills): a store miss writes back without a fill, a later
       load misses (run last). Two harts' store misses of one line in consecutive cycles.
       Flush-all, image.
   * - ``dc_wb_stfill`` (server-main)
     - A store of a hart 0 to 5 cycles after its own load's miss completed (the line still in
       the fill path): one fill, one way holds the line, the store merged (another hart's load
       hits and returns it). Random traffic of every hart over few write-back lines; flush-all,
       image.
   * - ``dc_wb_sb`` (server-main)
     - The memory port does not accept, so the issue pointer waits at a write-through (or
       device) store; stores of two harts to one doubleword of a cached write-back line enter
       behind it (no merge across harts), or, as the control case, to two lines; then the port
       accepts: every store acknowledged within 2,000 cycles, a third hart's load returns both.
       Random traffic over few doublewords of the write-back and write-through segments with the
       store-buffer port accepting one request in ten; flush-all, image.
   * - ``dc_wb_cmd`` (server-main)
     - Clean-all over 16 lines, 8 dirty: exactly the dirty lines written back once, whole and
       exact, all still hit; a second clean-all writes nothing; stores to four lines, flush-all:
       exactly those four written back, every line misses and refills with the stores. A
       flush-all pulsed while a clean-all walks is ignored (the lines still hit). Random traffic
       of every hart with cache-block operations while clean-all and flush-all commands follow
       each other; quiet flush-all, image.
   * - ``dc_wb_cbo`` (server-main)
     - cbo.clean, cbo.flush, cbo.inval on a dirty, a clean and an uncached line of the
       write-back segment: PARKED, completion with rdata 0; clean and flush of the dirty line
       write it back once, exact, acknowledged before the completion; clean keeps a cached line
       (DONE after), flush and inval leave it uncached; inval of the dirty line discards its
       stores (the next load returns memory's data). Write-through line: clean no effect, flush
       and inval invalidate, no memory traffic. DTCM, ITCM, non-cacheable and device segment:
       completion, no traffic; shared register segment, fast page, private segment, a closed
       segment: store/AMO access fault, no firewall event. A clean behind a held store
       acknowledge of its hart waits for it; store then clean of its line writes the store
       back; clean of a line whose eviction waits for a late acknowledge completes after it;
       flush and inval of a line whose fill is in flight leave the fill uninstalled. Four harts
       flush four dirty lines at once.
   * - ``dc_wb_ecc`` (server-main)
     - Tag word (RAM bits flipped, events strict): single-bit, clean line: corrected event at
       the line, refilled once, no write-back; single-bit in a tag bit, dirty line: corrected
       event, the line written back whole to its own address, the load completes after the
       acknowledge; double-bit in the check bits, dirty line: uncorrected event (tag bits 0),
       no write-back, the stores lost; double-bit, clean line: corrected event, refilled. Dirty
       data: a double-bit word written back by cbo.flush with WUSER on its beat only (the other
       word exact), one uncorrected event at its doubleword; a single-bit word corrected in the
       burst, one corrected event. The tag injection control on the store that dirties a line
       flips the tag word's dirty bit; the next lookup evicts the line (corrected event).
   * - ``dc_wb_scrub`` (server-main)
     - Disabled: an error stays, no event for a walk's time. Enabled (interval 4, acting as 16)
       with six errors placed: single-bit data error of a clean and of a dirty line corrected in
       place (RAM rows hold the reference, loads hit without an event, the dirty line stays
       dirty); double-bit of a clean line invalidated, of a dirty line written back with WUSER on
       its beat and invalidated; single-bit tag word error of a clean line corrected in place;
       double-bit tag word error of a dirty line invalidated without write-back (stores lost):
       each event once, strict. Then enabled (interval 16) under random traffic of every hart:
       no event, image exact.
   * - ``dc_wb_random`` (server-main)
     - Random traffic of every hart over the write-back, write-through, non-cacheable and device
       segments and the TCMs with cache-block operations (inval only outside write-back
       segments), FENCE, FENCE.I, atomics, kills and flushes, random latency and back-pressure on
       every port, interleaved fill beats; few lines (dirty victims all the time), the pool, one
       and two harts, slow acknowledges (the eviction buffer full); flush-all and image after
       each phase.
   * - ``top_wb_mt`` (server-main)
     - ``wb_mt.c`` on harts 1..4: three passes over each hart's buffer (word, halfword and byte
       stores by turns, every word read back; the four buffers share the cache's sets, so lines
       are evicted dirty and refilled on every pass), every hart's byte of every word of 16
       shared lines, a partial rewrite left dirty; flush-all by the firmware; every byte of the
       buffers and shared lines in the AXI memory equals the model's; write-back bursts seen.
       Records against the model and Spike (harts 1..4 in one run).
   * - ``top_wb_cbo`` (server-main)
     - ``wb_cbo.c`` on hart 1 against the model and Spike (``--isa`` with ``zicbom``,
       ``--blocksz=32``): clean, flush and inval of dirty, clean and uncached lines, of a DTCM
       word and of a device word; at each step mark the cleaned or flushed line in the AXI
       memory equals the model's; code written through the write-back segment, cbo.clean and
       FENCE.I, then executed (fetched from memory); the buffer after the flush-all.
   * - ``top_wb_fence`` (server-main)
     - ``wb_fence.c`` on hart 1: eight dirty lines evicted by loads, a mark, FENCE, a device
       store; write responses 60 to 100 cycles late. Every write-back whose AW came before the
       mark has its B before the device write's AW; the eight lines written back before it;
       the lines in memory. Records against the model and Spike.
   * - ``top_wb_excl`` (server-main)
     - ``wb_excl.c`` on hart 1, segment 12 write-back and exclusive-capable: stores to two words
       of a line, AMOADD.W, LR/SC of the first word, an LR/SC loop on a counter of the line; the
       dirty line is written back before the first exclusive read; two exclusive reads and
       writes of the first word, six or more exclusive writes of the counter; the line in memory
       after the flush-all. Records against the model and Spike.
   * - ``top_wb_excl_st`` (server-main)
     - ``wb_excl_st.c`` on hart 1, segment 12: stores to a counter and a second word of one line,
       FENCE, LR.W of the counter, a store to the second word (the reserved line is kept out of
       the cache: a partial line write), SC.W of the counter. After a successful SC the counter
       in the AXI memory is the SC's value (check ``excl_sc_kept``: the flush after the SC writes
       no older copy of the line over it); the line after the flush-all. Records against the
       model.
   * - ``top_wb_excl_ord`` (server-main)
     - ``wb_excl_ord.c`` on hart 1, segment 12: a store to a word of a line that is not cached
       (write-allocate miss) right before LR.W of the word. Every write of the line that carries
       the store's bytes has its B before the exclusive read's AR (check ``excl_read_order``).
       Records against the model.
   * - ``dc_wb_race`` (server-main, own bench)
     - Ten steps, each on a clean write-back line with a double-bit error placed in word 5: a
       store of hart 2 to word 0, 0 to 9 loads of hart 4 to another set, then hart 3's load of
       word 5 (in one step the store's update lookup follows that load's lookup by one cycle,
       so the load clears the way after the update's read). No update writes its row and dirty
       bit into a way that is not valid (check ``wb_race_store``), and word 0 then reads the
       store's value.
   * - ``dc_wbev`` (server-main, own bench)
     - ``idscp_dc_wbev`` alone, 20,000 cycles of random eviction buffer and pipeline events in
       phases of their own densities, a reset in the middle: every cycle's output against the
       bench's model of the D-cache chapter's rule (the eviction buffer's event first; a
       pipeline event at once, or held and sent whole in the first cycle without an eviction
       buffer event; a further one takes the register as the held one leaves, or is dropped).
       Fails when a case of the rule was never made. Not checked: the events' sources in the
       D-cache (the merge alone).

Results (seed 1, server-main, this revision, with the recovery unit and the performance
monitors; checkpointing is on from reset, so every store of the ``top_wb_*`` programs is held
and released before it reaches the cache): every ``top_wb_*`` test passes (``make test
TESTS="top_wb_mt top_wb_cbo top_wb_dbg top_wb_excl top_wb_excl_st top_wb_excl_ord
top_wb_fence"``; ``top_wb_mt`` saw 4,170
write-back bursts, none with WUSER), and so do ``top_rcv_wb``, ``top_rcv_seq`` (with its
cache-block operations) and ``top_rcv_hold`` (recovery unit section) and ``rb_status`` in both
configurations. Every ``dc_wb_*`` unit test passes (``make test TESTS="dc_wb_alloc dc_wb_cbo
dc_wb_cmd dc_wb_ecc dc_wb_evict dc_wb_race dc_wb_random dc_wb_sb dc_wb_scrub dc_wb_stfill"``),
and so does
every other ``dc_*`` test in every configuration it has. The failure of ``dc_wb_cmd`` seen before (part 3: a FENCE of hart 2 answered
DONE at cycle 15,940 while the bench counted a store of the hart as not acknowledged) was the
bench's: the unit acknowledges a write-back store when its store-buffer entry's acknowledge
flop is set, and in the cycle in which the last such entry of the hart was acknowledged the unit
answered the FENCE DONE, as the D-cache chapter gives it (FENCE waits for the hart's stores to
be acknowledged; the line holds the store from its update's W stage on); the bench recorded that
acknowledge in its sample phase, after its commit phase had checked the FENCE's response of the
same cycle. It now takes the acknowledges at the start of the commit phase. ``rb_status``
failed on its model, which gave DC_CTRL[8] as the D-cache's busy input alone; the model now
follows the register chapter (busy in the command's pulse cycle). Design bugs
these tests found, all fixed:

* A load that waited for a write-back of its line left its wait only at a store-buffer
  acknowledge, not at an eviction buffer free or a line operation's end (``dc_wb_evict`` part 2,
  ``dc_wb_ecc`` part 3: the load never completed).
* A store-buffer entry that depended on an older entry of a write-back segment (same doubleword,
  not merged) was never released: the dependency was cleared only by memory-port acknowledges
  (``dc_wb_sb``, ``dc_wb_cbo`` part 5, ``dc_wb_stfill``, ``dc_wb_cmd`` part 3, ``dc_wb_random``:
  assertion ``a_dep_valid``).
* The compute pipeline added the register named by a cache-block operation's operation field
  (bits 24:20, x1 for ``cbo.clean``) to rs1: ``top_wb_cbo``'s first ``cbo.clean`` reached the
  D-cache at 0x5000_1082 instead of 0xD000_1004 and took cause 7.
* A cache-block operation without effect (TCM, non-cacheable or device segment) answered DONE in
  W, not PARKED as the response table gives (``dc_wb_cbo``, 16 errors).
* The retire record of a cache-block operation reported a memory write; it now reports no memory
  access, as the reference model and Spike log it (``top_wb_cbo``).
* A retried store update renewed the four-cycle retry shadow of the updates behind it, so a dense
  train of store updates of write-back lines retried for ever (``top_wb_mt``: the store buffer
  full, no hart finished).
* DC_CTRL[8] (busy) read 0 in the cycle of a flush-all command's pulse, before the D-cache's walk
  had started, so that the firmware's first read right behind the command ended its wait
  (``top_wb_mt``: the run ended 386 cycles after the command with 56 of the 128 words of the
  harts' last stores still only in the cache).
* A store released by the recovery unit into the store buffer took the write-back attribute of
  the entry's previous occupant, not its own (found by review when the write-back D-cache met
  the recovery unit; ``top_rcv_wb`` checks that no store-buffer write reaches its write-back
  segment, and was run only on the corrected design).

Memory self-test
----------------

Memory built-in self-test and TCM row remap (memory self-test chapter ``doc/units/mbist.rst``;
``Cfg.mbist``, server-main). Expected values come from an independent model in the test of the
chapter's algorithm (element order, backgrounds, address order, the first failing read per
array), never from the controller. Faults are planted by the bench only, in the behavioural
array of a RAM wrapper (the names that the fault-injection bench uses): a stuck-at cell (one bit
of one word) is written with its stuck value 0.1 ns after every rising ``clk_core`` edge, after
the RAM's own write of that edge and before the next read, so every read returns the stuck value
and no write changes it; an idempotent coupling fault writes 1 into a victim cell when its
aggressor cell (another word) has risen since the previous cycle. The RTL has no fault switch.
The behaviours to test:

.. list-table::
   :header-rows: 1

   * - Behaviour
     - What is checked
   * - Strap run, no fault
     - ``mbist_strap_i`` = 1 at reset: MBIST_STATUS busy from the first cycles after the reset
       release for F + 15 D + R cycles (the chapter's figures: 245,769 in server-main, within a
       few cycles of the sampling edge), then done = 1, fail = 0, strap = 1; every present
       array RESULT present = 1, tested = 1, fail = 0; absent arrays (recovery of harts 5..7)
       present = 0, tested = 0. The control core fetches nothing before busy falls and the TCM
       init pass that follows; an AXI-subordinate TCM write presented during the run waits
       and completes after init with its data readable. The run's accesses reach every word of
       every present array (a probe counts the collar's writes and reads per array: 10 + 5
       operations per word over the array's depth).
   * - Strap 0
     - No run: busy never set, boot timing as without the feature (the existing boot tests
       run with the strap tied to 0).
   * - Debug start, each algorithm
     - With the boot hold set: MBIST_CTRL start with alg 0, 1 and 2, all = 1 and with a
       MBIST_SEL mask: busy for F + P D + R cycles (P = 10, 5, 15); only the selected present
       arrays tested (a probe sees no collar access on the others); results cleared at the
       start; after the run every tested word reads back zero (the TCM through its ports,
       after the init pass).
   * - Element order and backgrounds
     - A probe on the collar of a small and a large array records the operation stream: for
       each element the order of addresses (up or down), read-then-write per address, the
       written and expected words (0, 1, P with bit i = i[0] XOR a[0], ~P), one access a cycle,
       no access past the array's depth; smaller arrays idle while the address counts past
       their depth.
   * - Planted faults
     - A stuck-at-1 and a stuck-at-0 of one read-data bit on the ITCM (lane 0 and lane 1: bit
       index 39 + b), a DTCM bank, an I-cache data way, a D-cache data row (a high word, bit
       above 300), a tag array, the trace RAM and a checkpoint file: RESULT fail = 1 with the
       first failing address, FAIL_BIT bit and element equal to the model's, more = 1; the
       other arrays pass; MBIST_STATUS.fail = 1. A fault at one address only: the first failing
       address is that address, more as the model says. The same per algorithm (the
       checkerboard finds a stuck bit at the address whose expected value differs first).
   * - Refused starts
     - Start with the boot hold released (control core running), with alg = 3, with an empty
       selection (mask of absent arrays only), and while a run is busy: refused = 1, no run,
       results and a running run unchanged.
   * - Fencing
     - During a run: no grant of any TCM port (ready low) until the init pass after the run;
       the I-cache refuses lookups; the I-cache and D-cache valid bits are clear after the run;
       the unit assertions that no user access reaches a tested array hold; no EMU record and
       no error event from BIST reads (a run over a planted fault leaves the EMU empty).
   * - Register access
     - The APB window 0x400..0x4FF: CTRL and SEL writable with strobes, the other registers
       read only, offsets past FAIL_BIT[29] and unlisted ones answer ``pslverr``; BLK_MBIST at
       0x0021_8000 read by the control core with the same values, writes answered with error,
       EXT and DBG reads allowed, compute accesses denied; 0x0021_7000 still a hole
       (``rb_fabric`` unit test and the top-level bus-error test).
   * - Row remap
     - REMAP[k] for the ITCM and both DTCM banks: a planted stuck-at on a row's RAM read data
       (which SECDED corrects or poisons without the remap); with the remap enabled the row
       reads back what is written through every port (control core, compute, AXI subordinate,
       debug), with byte writes (read-modify-write) and AMOs on the DTCM, no error event; the
       REMAP write loads the spare with zero (a read after the write returns zero without
       error); error injection into the remapped row gives the corrected or uncorrected event
       with the row's address; the scrubber corrects a single-bit error injected into the
       spare; the init pass after a self-test writes the spare (remap enabled during a debug
       test: zero after it); REMAP read only for EXT and DBG (write answered with error),
       fields past the row width read 0.
   * - Configuration without the feature
     - bringup-min: the window answers ``pslverr``, BLK_MBIST is a hole, the REMAP offsets
       answer with error, ``mbist_strap_i`` = 1 changes nothing (boot as with 0).

Tests of this revision. The tests ``top_mbist_pass`` to ``top_mbist_off``
(``dv/unit/top_mbist_*``, server-main but the last, the shared top-level bench) are written from
this chapter by someone other than the designer. Their common
parts are in ``dv/unit/top_mbist_common``: the model ``idscp_mbist_model`` (array table of the
chapter with widths and depths from the configuration, the eleven elements with direction,
read-then-write order and background, F + P D + R, and the prediction of RESULT and FAIL_BIT of an
array for a set of faults: the run replayed on the words the faults touch, in element order and
in each element's address order), the probes ``idscp_top_mbist_probes.svh`` (fault process, back
door of every array, TCM grant counter on the five ports, EMU event log) and the base test
``idscp_top_mbist_base_test`` (APB window access, busy-time measurement, result comparison, back-door
fill and check, firmware commands, boot). The busy time is measured by polling MBIST_STATUS: the
fall of busy lies between the last read that saw it set and the first that saw it clear (about
three cycles apart); the chapter's figure must lie in that interval widened by 2 cycles (4 for
the strap, whose start point is the reset release). Every wait is bounded and the whole test has
a cycle watchdog. The firmware ``cc_mbist`` (``dv/tests/cases/cc_mbist.c``, ``mbist_test.h``)
copies BLK_MBIST into the DTCM, remaps each failing TCM row through REMAP and serves the bench's
store and load commands; ``mbist_cmp`` serves word and byte stores, loads and AMOADD.W on compute
hart 1.

.. list-table::
   :header-rows: 1

   * - Test (server-main)
     - What it checks
   * - ``top_mbist``
     - The strap run: busy for the chapter's 245,769 cycles (polled over APB), done, strap, no
       failure, every present array tested and passing (the recovery arrays of harts 5..7
       absent); then the AXI-subordinate load of the firmware and hart 1's CRC32 program, the
       release and the run checked against the model and Spike (the TCMs re-initialised, the
       caches empty). A start with the control core released: refused. After a reset with the
       boot hold: stuck-at faults planted by force on the read data of the ITCM lane 1 (bit 3
       at 1: array bit 42), DTCM bank 1 (bit 37 at 0), I-cache data way 1 (bit 65 at 0) and the
       trace RAM (bit 1 at 1), March C- and then the checkerboard on arrays 0, 2, 6, 15 and 16:
       run lengths, status, and per array the first failing address, bit, element and the more
       flag equal to the test's own walk of the elements over the array's depth; array 16
       passes, array 1 (not selected) is not tested.
   * - ``tcm_remap``
     - The TCM subsystem alone, for the ITCM row 37 and the DTCM words 1000 (bank 0) and the
       last of bank 1: REMAP's row field masked to the RAM's row width, EXT writes refused,
       DBG reads; the remapped row reads zero after the REMAP write, the neighbour row
       unchanged; writes and reads go to the spare (bit flips planted in the RAM row stay
       invisible, no SECDED event); on bank 0 a byte write (read-modify-write) and an AMO of
       the compute port on the spare; an injected flip in a write of the remapped row gives one
       corrected event with the row's address; with the remap off the RAM row (which took
       every write) is read again, corrected and reported.
   * - ``top_mbist_pass``
     - Reset values of the window (MBIST_STATUS with the array count 30, RESULT present per
       array, FAIL_BIT 0, an unlisted offset answering ``pslverr``, a write to MBIST_STATUS
       ignored). Both algorithms on every present array, after every array was filled through the
       back door with non-zero words (valid codewords in the TCMs): busy for 245,769 cycles and
       set at four points inside the run, every array passes, no EMU event, every word of every
       array zero after the run, the TCMs' first and last words zero through the AXI subordinate
       after the init pass. Then the complex boots: harts 1..4 run CRC32 loops from cacheable
       external memory through both caches with checkpointing, every record against the model
       and Spike, each hart's buffer CRC32 computed in the bench.
   * - ``top_mbist_alg``
     - The checks of ``top_mbist_pass`` (its base class) for each algorithm alone: March C- on
       every array (163,849 cycles), then the checkerboard (81,929 cycles) on a selection of nine
       present arrays and one absent one (MBIST_SEL reads back the present ones, MBIST_CTRL
       keeps all and alg); every array not tested reads tested 0 and is unchanged (64-bit hash of
       all its words; the untested DTCM bank is not re-initialised).
   * - ``top_mbist_fault``
     - The model's predictions against ten cases worked out by hand from the element table
       (stuck-at-0 and 1 in both algorithms and both word parities, couplings with the aggressor
       below and above the victim, two stuck bits in a word, element order over address order).
       Sixteen faults in fourteen arrays: ITCM lane-0 data bit (stuck-at-1, row 7100) and lane-1
       check bit 39 + 35 (stuck-at-0, row 7000, a lower address found later), DTCM bank 0 check
       bit 38, DTCM bank 1 at words 3 and 9000, I-cache tag parity bit 19 (way 1), I-cache data
       parity bit 65 (way 0), a coupling in I-cache data way 1 (aggressor word 10, victim 20), a
       D-cache tag bit (bank 1 way 0), a coupling in D-cache tag bank 0 way 1 (aggressor 100,
       victim 50: found by the descending element 3), D-cache data bit 301 (bank 0 way 1) and two
       stuck-at-1 bits 7 and 200 of one word (bank 1 way 1: bit 7 reported), the trace RAM's bit
       63, a checkpoint-file check bit (hart 2) and a recovery-log bit 43 (hart 4). Both
       algorithms on every array, then the checkerboard with the faults removed; after each,
       every RESULT and FAIL_BIT (fail, address, bit, element, more; tested; present) and
       MBIST_STATUS.fail equal the model's, the ten fault-free arrays pass, the second run's start
       cleared the first's results, no EMU event.
   * - ``top_mbist_fault_cb``
     - The faults of ``top_mbist_fault`` (its base class) under the checkerboard alone (first
       failures at element 7 or 9 by the parity of bit and address, more only where a second read
       fails) and under March C- on a selection of seven arrays that leaves seven faulty arrays
       out (those read tested 0 and pass); every register against the model, no EMU event.
   * - ``top_mbist_strap``
     - Six faults planted while the core reset is asserted (ITCM lane-1 data bit, DTCM bank 1
       check bit, I-cache data parity bit, D-cache data bit 311, trace RAM, checkpoint file),
       ``mbist_strap_i`` = 1 with the boot hold: busy from the first cycles for 245,769 cycles;
       no grant on any TCM port (probe) until the run and the init pass (16,384 cycles) are over,
       and an AXI-subordinate DTCM write presented 1,000 cycles after the release completes only
       then, its word readable; MBIST_STATUS done, fail and strap, every present array tested
       with the model's results, the recovery arrays of harts 5..7 neither present nor tested;
       no EMU event. After the release the firmware's copy of BLK_MBIST equals the APB window
       word for word and REMAP reads back the repaired ITCM and DTCM bank 1 rows (control core
       and AXI subordinate); hart 1 runs the CRC32 program from the TCMs (model and Spike).
   * - ``top_mbist_strap_nohold``
     - The strap without the boot hold, the reset vector in external memory (a jump to itself in
       the AXI memory, also run by the model): busy for 245,769 cycles from the first cycles,
       and the control core's first record comes after busy has fallen.
   * - ``top_mbist_remap``
     - Two stuck cells in one word of each TCM RAM (ITCM row 6000 lane 0, DTCM bank 0 word 5000,
       DTCM bank 1 word 3000). The checkerboard on the three RAMs finds each at the model's bit
       and element; without a remap a write that contradicts both cells reads back with SLVERR and an
       uncorrected event at the word. The firmware remaps the three rows from RESULT.addr (its
       copy of BLK_MBIST and REMAP checked as in ``top_mbist_strap``). Each remapped word (both
       ITCM lanes, both DTCM words) reads zero after the REMAP write, then returns every value
       written through the AXI subordinate (word; byte strobe on the DTCM), the debug system bus,
       the control core (word; byte on the DTCM) and compute hart 1 (word and byte stores, AMOADD.W
       with its old value on the DTCM; loads of the ITCM words), every hart load also compared
       with the model by the retire scoreboard; no EMU event meanwhile. Injection into the spare:
       DTCM bank 1 data bit 5 (corrected data, one corrected event with the word's address and
       the syndrome of column 5), bits 1 and 9 (SLVERR, one uncorrected event), ITCM lane 1
       check bit 1 (corrected, syndrome 0x0200 at the lane-1 address). Scrubber at interval 2: a
       single-bit error injected into the ITCM spare is found by the walk (SCRUB_COUNT counts,
       one corrected event of hart 0 at the row with the syndrome of the bit) and written back (a
       later read gives no event). REMAP from EXT (SLVERR) and DBG (bus error) refused and
       unchanged; all ones written by the control core read 0x1FFF_0001 (ITCM) and 0x3FFF_0001
       (DTCM); with the remap moved away the faulty RAM word reads poisoned again, moved back the
       spare reads zero. The firmware and hart 1 finish with their verdicts.
   * - ``top_mbist_fence``
     - On the running complex (firmware and hart 1 serving commands) a debug start is refused
       (refused set, busy never seen in 20 status reads, the results and MBIST_SEL unchanged,
       MBIST_CTRL holding the refused write's alg and all), also
       with the control core and hart 1 halted; both harts' DTCM loads and stores before and
       after are correct; both finish with their verdicts. After a reset with the boot hold:
       starts with alg 3 and with a selection of absent arrays only (MBIST_SEL reads 0) are
       refused. A checkerboard run on DTCM bank 1, I-cache tag way 0, D-cache data bank 0 way 0
       and the trace RAM: an EMU register read through the AXI subordinate completes during it;
       a second start is refused and leaves MBIST_CTRL, MBIST_SEL, the run's time and its results
       unchanged; an AXI ITCM read and a debug system-bus read of DTCM bank 0 presented at the
       start complete only after the run and the init pass with the words written before; no TCM
       grant before then (probe); the tested bank reads zero; no EMU event. A checkerboard run on
       two cache arrays: a DTCM read completes within 200 cycles during it. The complex then
       boots again and finishes.
   * - ``top_mbist_off`` (bringup-min)
     - The configuration without the feature: a core reset with ``mbist_strap_i`` = 1 starts no
       test (an AXI-subordinate DTCM write presented at the release completes within 200 cycles
       of the init engine's 513 edges); the APB window (CTRL, STATUS, SEL, RESULT[0],
       FAIL_BIT[29], a CTRL start) answers ``pslverr`` with read data 0; BLK_MBIST and the three
       REMAP offsets answer the AXI subordinate with an error; then hart 1 runs the CRC32 program
       from cacheable external memory (model and Spike).

Each test's header names the design faults it catches. Two faults planted in a scratch copy of
the RTL (not in the repository) were run against the tests they aim at: the controller's
element 3 (r0, w1) run ascending instead of descending, caught by ``top_mbist_fault`` (the
D-cache tag coupling with the aggressor above its victim reported at element 9 instead of 3,
and a second failing read of the I-cache data coupling), and a REMAP write that does not load
the spare row with zero, caught by ``top_mbist_remap`` (the spare kept its words when the remap
moved away and back). Results of this revision: README, Known issues.

Clock gating (common_cg, top_cg_*)
----------------------------------

Architectural clock gating (architecture chapter, section Clock gating, and the unit chapters'
sections Clock gating; ``Cfg.clock_gating``, server-main). The gating must be invisible: every
test of server-main runs with the gates, and each gated module asserts in every test that its
enable is complete (with the enable low, the next state of the gated flops equals their present
state: ``RfGateComplete``, ``DivGateComplete``, ``BufGateComplete``, ``RasGateComplete``,
``a_fb_gate_complete``, ``a_gate_complete`` of the debug blocks). The top-level tests below probe
the gated clocks and enables by their names (paths under ``idscp_top``; in the compute core the
index h of ``g_hart[h]`` and of the enable vectors is the hart id minus one, in the debug module
it is the hart id):

* register file of hart h: ``u_cmp.u_cp.g_hart[h].u_rf.clk_gated``, enable
  ``u_cmp.u_cp.rf_cg_en[h]``;
* divider: ``u_cmp.u_cp.u_div.clk_gated``, enable ``u_cmp.u_cp.u_div.cg_en``;
* fetch buffer and return stack of hart h: ``u_cmp.u_fetch.u_fe.g_hart[h].u_buf.clk_gated`` and
  ``u_cmp.u_fetch.u_fe.g_hart[h].u_ras.clk_gated``, enable ``u_cmp.u_fetch.u_fe.fe_cg_en[h]``;
* fill buffer of MSHR entry i: ``u_cmp.u_dc.u_lsu.u_mshr.g_entry[i].clk_fb``, enable
  ``u_cmp.u_dc.u_lsu.u_mshr.fb_cg_en[i]``;
* debug module: ``u_dm.gen_hart[h].u_hart.clk_gated`` (h = 0: the control core) and
  ``u_dm.u_sba.clk_gated``, enables ``cg_en`` in the same blocks.

A gated edge in cycle t means a rising edge of the gated clock at the edge that ends t. Expected
figures come from the chapters (wake-up bounds of zero cycles: the first gated edge after a wake
event is the edge of the first write it causes; the architectural latencies stated there), never
from the design.

Probes (``dv/unit/top_cg/idscp_top_cg_probes.svh``, included in the top-level bench): cycle k
ends at the k-th rising edge of ``clk_core`` after the core reset release; the enables, the retire
port and the watched ports are sampled at that edge, and each gated clock's edges are counted by
an always block on the clock and taken at the next falling edge of ``clk_core``. A history of the
last 16,384 cycles (edge and enable of every gate) and logs of events (interrupt-line rises at the
harts, the run controller's run bits and restart pulses, ``fetch_en``, divider start and done,
AXI read requests and last read beats at the pins, APB setup and completing cycles, halt requests
at the compute pipeline) and compute retire records serve the tests' measurements. Two checks run
in every test of the group, in server-main: ``cell`` (an enable high in cycle k gives a gated
edge in k, an enable low none; with ``test_en_i`` high an edge in every cycle) and ``rf_write``
(every retire record of a compute hart with a register write has an edge of that hart's
register-file clock in its W cycle, the record's cycle minus one). Each error line names its
check (``check <name>:``).

Programs: ``cg_cc`` (control core: starts every compute hart from external memory, then runs the
commands RUN = mask and RESTART of hart h from its command word) and ``cg_cmp`` (every compute
hart: first the OR of x1..x31 before any write, which the reference model checks to be zero;
then commands WFI with a trap, WFI woken without a trap, DIV and REMU after an ALU loop of n
iterations, a load from a new line of the hart's external area after such a loop), each
acknowledged before it acts; every WFI is followed by an ADDI, so that the first instruction after
a wake-up retires at W without a memory access. The tests write the commands through the AXI
subordinate, the interrupts (MSIP, MTIMECMP) likewise. Every retire record is compared with the
reference model; there is no Spike comparison in the directed tests (the testbench interrupts,
halts and restarts the harts); ``top_cg_rand`` compares with Spike.

.. list-table::
   :header-rows: 1

   * - Test (configurations)
     - What it measures and checks
   * - ``common_cg`` (unit, both configurations)
     - The cell and Verilator's scheduling of a derived clock: a chain free flop -> gated flop ->
       free flop with the enable toggled from a rising-edge flop on a random pattern. At every
       edge with the enable high in the cycle before, the gated flop takes the value that the
       free flop held before the edge (no shoot-through), and the downstream free flop takes the
       gated flop's value from before the edge; with the enable low the gated flop keeps its
       value and its clock has no edge; ``test_en_i`` high gives an edge at every edge; the
       gated clock is low while the free clock is low. The expected values come from a model in
       the test that applies the enable of the cycle before.
   * - ``top_cg_hart`` (server-main, bringup-min)
     - Register-file and front-end gates. Closed states beside running harts: one hart asleep in
       WFI, one held by its run bit, one halted (by hart index), no edge of their register-file,
       fetch-buffer and return-stack clocks in 300 cycles (``rf_closed``, ``fe_closed``). Per
       hart, the others asleep, at random phases: run bit set again, WFI ended by an MSI and by
       an MTI with a trap, WFI ended by an MSI without a trap, halt request of a sleeping hart
       (abstract write and read of x24 on the halted hart, then the resume), restart of a
       sleeping hart. ``wake`` (zero cycles): the first register-file edge after the event is in
       the hart's first W cycle after it, none before; the first fetch-buffer and return-stack
       edges are in the cycle in which ``fetch_en`` rises, none before. ``walk``: edges in 31
       consecutive cycles from the cycle after the restart pulse (or the pulse cycle), no
       front-end edge before ``fetch_en`` rises after it. Architectural figures: ``run_wake``
       (``fetch_en`` rises in the cycle the run bit is set; first record at most 6 cycles later),
       ``irq_wake`` (the interrupt record is the hart's first record after the line rises, its W
       at least 2 and the record at most 9 cycles after the rise; the handler's first record at
       most 7 cycles after the trap record; the first record after a WFI woken without a trap at
       most 9 cycles after the rise), ``halt_req`` (the halt request at the pipeline two cycles
       after the APB setup cycle), ``debug`` (the abstract write reads back), ``restart`` (first
       record at the restart PC, after the 31-cycle walk). In bring-up the architectural checks
       run and the gate checks do not apply (no gate).
   * - ``top_cg_div`` (server-main, bringup-min)
     - Divider gate. No edge over 500 cycles of polling (``div_closed``). Twelve DIV commands in
       turn on the harts (ALU loops of 20 to about 180 iterations before the divide: different
       idle lengths and phases), each a DIV and a REMU, then two harts at once. Per divide, t its
       start (X): ``div_wake`` edges in every cycle t .. t + 19, the first in t; ``div_closed`` no
       edge from t + 20 (result waiting in DIV_DONE, then idle) to the next start; ``div_done``
       done_o rises in t + 20; ``div_result`` the divide's record at most 24 cycles after t,
       its value against the reference model.
   * - ``top_cg_fb`` (server-main)
     - Fill-buffer gates, AXI memory in its fixed mode (20 cycles from AR to the first R beat, no
       back-pressure), prefetch off. No edge of any entry over 500 cycles of polling
       (``fb_closed``); twelve misses one at a time after ALU loops of 10 to about 120
       iterations, then two harts at once. With q the AR handshake and L the last R beat at the
       pins, A = q - 3 the allocation and F = L + 2 the last beat on ``fill_rsp`` (D-cache
       chapter, Entry life): the entry whose enable rises in A + 1 has its first edge in A + 1 and
       an edge in every cycle A + 1 .. F (``fb_wake``), F - A = 28 for the single misses
       (``fb_life``), no edge in the 40 cycles after F (``fb_closed``); every loaded value against
       the model.
   * - ``top_cg_dm`` (server-main, bringup-min)
     - Debug-module gates. No edge of any debug block over 1,000 cycles without APB transfers,
       an execute trigger programmed and a hart halted, and over 500 cycles with a second hart
       halted (``dm_closed``). Every transfer completes in the cycle after its setup
       (``dm_apb``). The first read after six idle periods of 100 to 400 cycles returns the
       trigger address, the held halt bit or the ID; a read after a write returns the written
       value (``dm_read``). Every debug block has an edge in each transfer's access cycle, none
       in its setup cycle nor, after a read, in the next cycle (``dm_wake``). A HART_CTRL halt
       reaches the pipeline one cycle after the access cycle (``dm_halt``). An abstract GPR read:
       edges of the hart block in the access cycle and the three busy cycles, none after, value
       against the model (``dm_acc``). A system bus read of a DTCM word: edges of the access block
       in a .. a + 3, none from a + 8, data against the model memory (``dm_sba``). Halt on
       restart armed keeps the hart block open; a restart by the control core then halts the hart
       before its first instruction, and after the resume it runs from the restart PC
       (``dm_hor``).
   * - ``top_cg_scan`` (server-main)
     - Scan-test override. A sleeping, a held and a halted hart, no divide, miss or APB transfer:
       their gates, the divider, the fill buffers and the debug blocks have no edge over 200
       cycles with ``test_en_i`` low (``scan_closed``), every gate of the complex has an edge in
       every cycle of 500 with ``test_en_i`` high (``scan_open``), and the quiet gates are closed
       again after it falls.
   * - ``top_cg_rand`` (server-main, bringup-min)
     - Random programs with sleeping and waking harts, compared with the reference model and with
       Spike: ``rand_cg_1`` and ``rand_cg_2`` (``gen_rand_prog.py --harts 4 --traps --sleep``;
       ``rand_cg_2`` also ``--irq``, with the interrupt agent's bursts) under the firmware
       ``rand_cc_cg4_*`` or ``rand_cc_cg2_*`` (``--waker``: a wake loop that arms the harts'
       timers, raises their MSIPs and toggles their run bits until every hart is done), AXI
       timing profiles 0 and 2; an APB read of ID every 5,000 cycles; in server-main every 2,000
       cycles a D-cache invalidate-all (DC_CTRL[2], through the AXI subordinate; the programs'
       cacheable segment is write-through) and 600 cycles in which the AXI memory answers every
       read 300 cycles after its AR, so that the running harts miss together and hold their
       fills: the random streams alone never have four fills in flight, and only four open the
       fourth entry's fill-buffer gate (the lowest free entry is allocated). ``cg_activity``:
       every hart slept and was held by its run bit in every run, the divider started, the ID
       reads right, every invalidation write is answered OKAY;
       ``cg_cover`` (server-main): every gate was closed in some cycle and opened again after it.
       The sleep slot (mstatus.MIE clear, mie.MSIE and MTIE set, WFI, then MSIP and MTIMECMP
       cleared and MTIE cleared) passes in Spike, whose own timer interrupt is pending, so that
       the commit logs compare record by record.

Measured with the gates (``make test TESTS=top_cg_hart``, server-main, seed 1; the chapters'
bounds in parentheses): run-bit wake to the hart's first record 4 cycles, 5 when its first
instruction is a TCM load that W holds for its data (at most 6); WFI woken by an MSI or an MTI:
trap record 8 cycles after the line rises (2 to 9), the handler's first record 15 (at most 7
after the trap record); WFI woken without a trap: first record 8 cycles after the line (at most
9). ``top_cg_div``: done 20 cycles after every start, the record 24 cycles after the start with
the other harts asleep. ``top_cg_fb``: entry life 28 cycles for every single miss at 20 cycles of
AXI latency, the first fill-buffer edge in A + 1.

Results (seed 1, server-main, ``make test.top_cg_<name>.server_main`` for each test):
``top_cg_hart``, ``top_cg_div``, ``top_cg_fb``, ``top_cg_dm`` and ``top_cg_scan`` pass, and
``top_cg_rand`` passes (the fill-buffer gates of MSHR entries 0 to 3 open 1,725, 464, 70 and 11
times over its two runs; the retire streams of both runs agree with the reference model and with
Spike). Earlier runs of this revision failed on errors of the tests, since corrected: the first W
cycle of a TCM load that W holds for its data, the divide's record latency with other harts' loads
in the pipeline, windows that ended before their last loop, the run-bit toggles of the wake loop,
the cycles right after a reset release. Bring-up (seed 1, ``make test.top_cg_<name>.bringup_min``,
no gate: the architectural and functional checks only): ``top_cg_hart``, ``top_cg_div`` and
``top_cg_dm`` pass (the halt request at the pipeline in a + 1), and so does ``top_cg_rand``.

Fault checks (one-line faults in a copy of the RTL, outside the repository, server-main):

* the register-file enable without its W term: all of ``top_cg_hart``, ``top_cg_div``,
  ``top_cg_fb``, ``top_cg_dm`` and ``top_cg_scan`` fail, each first on the register file's
  completeness assertion ``RfGateComplete`` at the first write after the boot;

* the debug hart block's enable without its APB access-cycle term, the block's completeness
  assertion made vacuous in the copy: ``top_cg_dm`` fails on its own checks (``dm_read``: the
  trigger address and the held halt bit read 0; ``dm_wake``: no edge in the access cycles; the
  halt request lost), ``top_cg_hart`` on ``debug`` and ``wake`` (the halt of a sleeping hart is
  lost; the run then ends by the wall-clock time-out), ``top_cg_scan`` on ``scan_closed`` (the
  hart it halts keeps running, so its gates do not close);
* not run in this revision (prepared, each aimed at the tests named): the divider enable without
  its start term or tied high (``top_cg_div``, ``top_cg_scan``, ``top_cg_rand``), the fill-buffer
  enable tied high or with done instead of not done (``top_cg_fb``, ``top_cg_scan``), the walk
  term of the register-file enable removed (``top_cg_hart``), the front end's enable without
  ``fetch_en`` (``top_cg_hart``), the register-file gates' test enable tied low
  (``top_cg_scan``), the system-bus block's enable without its state term (``top_cg_dm``).
  ``top_cg_rand`` was not run against a fault.

Redundant-thread mode (top_rtm_*)
---------------------------------

Hart pairs in redundant mode (recovery unit chapter, section Redundant-thread mode; ``Cfg.rtm``,
server-main: pairs (1, 2) and (3, 4), Q = 16, C = 8). Expected values come from the reference
model and Spike as for the recovery unit: a pair runs one program, so the leading and the
trailing hart's records are both compared with the same Spike log (``mhartid`` of the trailing
hart reads the leading hart's id) and with the model of the leading hart; the trailing hart's
store records are not memory writes (the model memory takes the leading hart's stores once);
each rollback record (one per hart of the pair, ``tval`` = D for the trailing and D_L for the
leading hart) rewinds that hart's stream. A double upset of a register-file word (the EMU's
register-file injection with two bits, which leaves the word parity right) in the trailing
hart makes a real divergence without a force. Behaviours to test:

#. Pair start and one thread of work: firmware sets RTM_CTRL (both harts stopped), writes the
   same RESTART_PC, restarts and runs both (one write each); both harts' records equal the Spike
   log; every store appears once on the AXI manager or the TCM port, after both harts retired
   it; CRC32 results exact; RTM_STATUS mismatch count 0.
#. Loads under concurrent writes: another hart, the control core or the AXI subordinate writes
   words that the leading hart reads, between the leading and the trailing hart's loads: no
   mismatch, the trailing hart's rd values are the leading hart's.
#. Non-deterministic inputs through the LVQ: ``mcycle``, ``time``, ``mip``, ``mhartid``, the
   counters, context-queue pops (sent to the leading hart only), AMO, LR, SC (success and
   failure), uncached and device loads: the trailing hart's values equal the leading hart's,
   no mismatch; each device and uncached load is one AXI read, each pop one pop.
#. Interrupts: timer, software and external interrupts of the leading hart: the trailing hart
   takes the same trap at the same record number with the same cause; interrupts raised on the
   trailing hart's lines alone never trap it; the trailing hart's WFI does not sleep.
#. Faults through the LVQ: the loads of ``err_load_4`` (SLVERR, DECERR, poison) and a firewall
   store on the leading hart: the trailing hart takes each fault with the same cause and
   ``mtval``.
#. Mismatch of each kind: a store (kind 1, held store data differs), an access (kind 2: load
   address, AMO operand), an interrupt point (kind 3, by force), the sequence (kind 4) and a
   CSR address (kind 5, by force) and the register state (kind 6: a register write of the
   trailing hart that differs before a commit point, the register-write signatures): RTM_STATUS
   count and kind, the ``ERR_SRC_RTM`` event (hart,
   PC, kind) and the trailing hart's rollback event (trigger 2), a rollback record of each hart
   with the common checkpoint PC, the mismatching store never performed, the kill one cycle
   after the trailing hart's W cycle, and the run's results right after the re-execution.
#. Escalation: a permanent divergence (a force held): the second rollback to one checkpoint
   escalates, both harts stop with one uncorrected event; firmware restarts both and the rerun
   is right.
#. Rollback triggers of either hart: ROLLBACK commands to the leading and to the trailing hart,
   a register-file parity error of either, the watchdog time-out with RCV_WDT_ENABLE: each rolls
   both back (two records, one event of the trailing hart), no access performed twice.
#. Slack bounds and deadlock freedom: the trailing hart halted by the debugger (the leading hart
   stops with LVQ use <= 16, SCQ use <= 8, lag <= 128, read in RTM_STATUS), then resumed; the
   leading hart halted (the trailing hart stops at lag 0); random halts and resumes of both; the
   pair always completes.
#. Register rules: a write changing RTM_CTRL while either hart is running or restarting answers
   with error and leaves the bit; while both are stopped it is performed; RTM_STATUS fields;
   the offsets 0x00C to 0x01F answer with error where ``Cfg.rtm`` = 0.
#. Start and stop protocol: the trailing hart restarted some cycles after the leading hart (no
   mismatch: the leading hart waits); the stop (leading RUN cleared, lag 0, trailing RUN
   cleared, bit cleared) and the harts' independent runs after their restart.
#. Two pairs at once, with the other tests' programs, and a pair beside independent harts when
   only one pair's bit is set.
#. Figures: IPC of one pair and of two pairs on the CRC32 loop (reported, no target); mismatch
   to kill and to rollback record latency.

``top_rtm_smoke`` (designer's bring-up test, server-main): the test sets pair 0 in redundant mode
through RTM_CTRL while the harts are stopped after reset; the firmware ``cc_rtm_p1`` starts the
pair by the chapter's start protocol (one RESTART write with both bits, then RUN) and harts 1..4
run the CRC32 passes of ``rcv_crc_p1`` (``rcv_crc`` built for the threads 1, 3 and 4, so that
hart 1 waits for the exit words of threads 3 and 4 only) beside harts 3 and 4 in independent
mode; hart 1's records are compared with the model and Spike, every record of hart 2 with hart
1's record of the same number (the retire scoreboard's twin check, ``set_twin``), the result
words with the bench's CRC32; a clear of RTM_CTRL while the harts run is refused; no mismatch
and no rollback may occur; once hart 1 has ended (tohost, its final WFI) hart 2 has retired as
many records, and RTM_STATUS[0] is at rest (no mismatch, the bit, empty queues, a lag of 0).

The tests as written (``dv/unit/top_rtm_*``; shared classes in ``dv/unit/top_rtm``: the base test
``idscp_top_rtm_test``, the scoreboard ``idscp_top_rtm_sb`` and the probes
``idscp_top_rtm_probes.svh``; programs ``cc_rtm.c``, ``rtm_work.c``, ``rtm_irq.c``, ``rtm_mm.S``,
``rtm_csr.S``, ``rtm_csrdata.S`` and ``rtm_test.h`` in ``dv/tests/cases``). A pair in the mode is one *thread*, whose
id is its leading hart's; the compute programs are built for the threads (``CMP_HARTS``), and the
trailing hart, which reads the leading hart's ``mhartid``, stores to its thread's exit word, which
ends its run for the bench as a hart's own exit word does. The firmware ``cc_rtm`` serves the
command words of the recovery tests, starts a pair by one RESTART write with both bits and one RUN
write, and counts the mismatch records it takes. The scoreboard checks the leading hart, and every
hart alone, against the reference model and the thread's Spike log through the rollbacks (undo
journal); the pair's start, a restart before the hart's first record at its entry, does not end the
Spike comparison (a later restart does). The trailing hart is not stepped through a model (its
stores are not memory writes, its loads are the leading hart's): its records are kept, a rollback
record drops its last D, and at the end its kept records must equal the leading hart's record by
record (PC, instruction, trap and cause, register and value, memory address, byte enables and store
data) and the thread's Spike log. The k-th rollback records of the two harts must have the same
checkpoint PC and trigger code and keep the same number of records (the common checkpoint). After
every record of a pair the lead of the leading hart must be at most 128 records, Q records that make
an LVQ entry (accesses, faults, interrupts, non-deterministic CSR reads and marks: CSR marks, and an
interval mark after K = 16 records without an entry, held stores apart, the count starting again at
a pair reset and a rollback) and C stores that make an SCQ entry (section Slack and stalls). A pair
that a test puts out of step (a restart of one of its harts alone, whose results the chapter leaves
undefined until both harts are restarted together) has its records counted, not checked, until each
hart's first record after the restart of both; its mismatch events in that time are not among the
expected ones (each must still be a corrected event of the trailing hart, and RTM_STATUS counts
them). Common checks of every test: the firmware's verdict; per thread its result, done word, buffer
CRC32, output words and their CRC32 in memory against values computed in the bench from the
program's specification (IEEE 802.3 CRC32); every store of a thread into its external data written
over AXI exactly once, per doubleword in order, with the byte enables and data of the leading hart's
kept store; the mismatch events (``ERR_SRC_RTM``: corrected, the trailing hart, the kinds expected),
one corrected recovery event of the trailing hart per rollback record, none of a leading hart, no
escalation; RTM_STATUS of both pairs at rest after the run (the bit, the mismatch count and last
kind, no lag, empty queues). Figures (reported, no target): per pair in the mode from start to end,
the thread's IPC (the leading hart's records from its first record to the trailing hart's last) and
the trailing hart's delay at the end.

.. list-table::
   :header-rows: 1

   * - Test (server-main)
     - What it checks
   * - ``top_rtm_base``
     - Pair (1,2) runs ``rtm_work_p1`` (its CRC32 table and buffer built by stores, eight CRC32
       passes each followed by 64 output words written by word, halfword and byte stores)
       beside harts 3 and 4 alone on the same program: the common checks, no mismatch and no
       rollback, and the pair's mailbox stores (marks, results, done word) each written into the
       DTCM once (compute TCM port) per store of the leading hart.
   * - ``top_rtm_other_writer``
     - The pair's input buffer in the DTCM (``rtm_work_dtcm``); from its second pass to its
       sixth, each load of the leading hart from the buffer makes the bench rewrite that word
       through the AXI subordinate. No mismatch, no rollback; the trailing hart's load values
       equal the leading hart's; at least eight loads of the trailing hart retired after the
       rewrite of their word had reached the DTCM while the leading hart had loaded it before
       (the cases a trailing hart reading memory would get wrong); each pass's CRC32 and the
       results against CRC32s computed from the bytes that the leading hart loaded (the pair is
       compared with the model, not with Spike, whose log holds the program's first buffer).
   * - ``top_rtm_atomic``
     - Pair (1,2) runs ``rtm_work_amo`` (``rtm_work_p1`` with, in each pass, an AMOADD.W, an
       LR.W/SC.W increment, an SC.W without a reservation and an AMOSWAP.W on the thread's words
       in the DTCM, and reads of mcycle, mcycleh and minstret) beside harts 3 and 4 alone: the
       common checks (the trailing hart's AMO old values, LR values, SC results 0 and 1 and
       counter values are the leading hart's, records compared, and Spike's), no mismatch, no
       rollback; each thread's atomic words in the DTCM after the run as for atomics performed
       once each; at least eight records of each kind (AMO, LR, successful SC, failed SC,
       non-deterministic CSR read) of the trailing hart.
   * - ``top_rtm_mismatch``
     - Pair (1,2) alone runs ``rtm_mm.S``: a store loop, a load chase and a count-down in which
       every register write feeds one check, with three instructions between a write and its
       first reader (the reader takes the word from the register file, not by forwarding or
       write-through); inside each loop the two-bit register-file injection (bits 4 and 5,
       parity unchanged) of hart 2. Three mismatch events of kinds 1, 2 and 6, at the loop's
       store, the loop's load and in the count-down (a wrong t3 written before the pair's next
       commit point: the signatures differ there, and no commit takes it); three rollback
       records of trigger 2 per hart at common checkpoints; the re-executions against Spike;
       the buffers right and every store written once (the mismatching ones never);
       RTM_STATUS[0] 3 mismatches, last kind 6; the firmware's last mismatch record (source 18,
       hart 2, the PC). Figures: cycles from each mismatch event to each hart's rollback record.
   * - ``top_rtm_csr_mismatch``
     - Pair (1,2) alone runs ``rtm_csr.S``: a loop of a DTCM load of a flag word (0), four NOPs,
       a branch out when it is not 0 and a read of mcycle into x0; after the loop a read of
       minstret. The two-bit injection into hart 2 hits the loop's only register write, the
       load: the trailing hart leaves the loop, and its read of minstret has the record number
       of the leading hart's read of mcycle. One mismatch event of kind 5 (CSR address) at the
       read of minstret; one rollback record of trigger 2 per hart at the common checkpoint;
       the re-execution against the model (the bench then sets the flag and both harts leave
       the loop); RTM_STATUS[0] 1 mismatch, kind 5; the firmware's mismatch record (source 18,
       hart 2, the PC, syndrome kind 5).
   * - ``top_rtm_irq``
     - Both pairs (``rtm_irq_p2``) take software (MSIP of the leading hart), external (a pulse
       of the thread's edge source) and timer interrupts (the handler re-arms six times) during
       eight passes, while the trailing harts' own MSIP and timer compare are raised. Every
       interrupt record of a leading hart has one of the trailing hart at the same record
       position with the same cause and PC, and the trailing hart has no other; the handler's
       counts in memory; the common checks.
   * - ``top_rtm_slack``
     - The debugger halts hart 2 at pass 2: the leading hart stalls, RTM_STATUS[0] within Q, C
       and 128 and at a stall point, its lag equal to the lead in the retire streams; halts
       hart 1 at pass 4: the trailing hart catches up (lag 0, empty queues, equal record
       counts); six random halts of either hart; the cycle watchdog; the common checks.
   * - ``top_rtm_ctrl``
     - ``rtm_work_short`` (three passes). RTM_CTRL writes (error response read in INTC BUSERR
       after a FENCE, value read back): performed while the harts are stopped, refused with
       error while a hart of the pair (or of the pair that a write would set) runs, no error for
       a write that changes nothing; writes of RTM_STATUS, of the slot of a pair that does not
       exist and of 0x01C refused. A restart of both harts of the pair together (the pair
       reruns, no mismatch); a restart of the trailing hart alone, after which the pair is out
       of step (not checked, its mismatch events free) until, 4,000 cycles later, both harts are
       restarted together: from then the pair reruns in step (records compared, no mismatch)
       and ends right, and RTM_STATUS[0] is at rest with the out-of-step mismatches counted; the
       stop protocol (RUN of the leading hart cleared, RTM_STATUS lag 0 and SCQ 0, RUN of the
       trailing hart cleared), RTM_CTRL = 0, and both harts restarted alone (hart 2 as its own
       thread 2, results right, its stores once over AXI, as those of threads 3 and 4).
   * - ``top_rtm_rollback``
     - Pair (1,2) runs ``rtm_work_short`` beside harts 3 and 4 alone. From pass 0, one trigger at
       a time (the next 1,500 cycles after both rollback records of the one before): a ROLLBACK
       command to the leading hart, one to the trailing hart, a register-file parity error of
       each (the EMU's register-file injection, one codeword bit), the watchdog's stage-1
       time-out of each with its RCV_WDT_ENABLE bit (the watchdog monitoring that hart alone,
       disabled after the time-out). For each: exactly one rollback record of each hart with the
       trigger code (4, 4, 1, 1, 3, 3) at the common checkpoint, one corrected recovery event of
       the trailing hart (addr the checkpoint PC, syndrome[2:0] the code, [7:3] for a parity error
       a register that the faulty hart wrote after the arm, else 0), none of the leading hart, the
       ROLLBACK pulse of the commanded hart only; RCV_STATUS[2] then counts six rollbacks. Then
       read port A of hart 2's register file held at a parity error (by force: the injection makes
       no permanent fault): one rollback of trigger 1, and the re-execution's next read
       escalates: one uncorrected event of hart 2 (addr the last rollback's checkpoint PC, code 1,
       bit 8 clear), no record of hart 2 between its last rollback record and the event at an LVQ
       entry (and fewer than K: no commit point of the pair there), no
       record of either hart after it and neither running (one cycle allowed), RC STATUS of both
       not running, RCV_STATUS[2] state 3, the control core's EMU interrupt, the firmware's record
       (source 17, uncorrected, hart 2, B_ADDR the checkpoint PC); the test restarts both harts
       (no quiesce time-out, RC EVENT done bits) and the pair reruns the program in step. The
       first run's records up to the escalation's checkpoint and the rerun's compared between
       the harts and with Spike; every store of the thread written over AXI once per kept store
       (the first run's to the checkpoint, then the rerun's); results; no mismatch event.
   * - ``top_rtm_csr_data``
     - Pair (1,2) alone runs ``rtm_csrdata.S``: two loops of a DTCM load into t3 (the loop's only
       register write), four NOPs and a CSR write (loop 1 ``csrw mscratch, t3``; loop 2 a branch
       on t3 to one of two ``csrwi mscratch, 5``, at P2 to go on and at P1 to leave, the same
       record count on both paths). The two-bit injection into hart 2 (bits 4 and 5) hits the
       load: loop 1 a mismatch of kind 5 at the CSR write (its write data differs from the
       leading hart's CSR mark), loop 2 of kind 4 at P1 (the leading hart's mark of that record
       number is at P2: the same class, address and data, another PC). For each one rollback
       record of trigger 2 per hart at the pair's commit point after the load (the mismatching
       PC less 16 and less 20); the re-executions against the model; RTM_STATUS[0] 2 mismatches,
       last kind 4; the firmware's last mismatch record (source 18, hart 2, P1, kind 4); AUX(1)
       = mscratch = 5.

Each test names in its header the faults that it catches. Not covered by these tests: the mismatch
kind 3 (interrupt point), which no program of the tests can provoke: the trailing hart issues its
instruction n only after the leading hart's record n has retired, so an IRQ entry n is in the LVQ
when the first pass of a divide n is checked in M, and the trailing hart takes the interrupt there
instead of at the divide's completion (a force inside the pair's checks would be needed); the kind 4
(sequence) as an expected event of another cause than a mark's PC (``top_rtm_csr_data`` expects one
of that cause; ``top_rtm_ctrl``'s out-of-step time gives one, which it does not check); a kind 6 directed at each of its two compares (an LVQ entry's, the caught-up point's: the
count-down of ``top_rtm_mismatch`` does not tell which found it); the compare of a mark's class
alone (two records of one PC are the same instruction, whose class no data changes, so a class
that differs comes with a PC that differs, which ``top_rtm_csr_data`` tests); the escalation of a
pair by a double-bit error of the trailing hart's log or checkpoint file, and a pair restarted by
the firmware's context queue after an escalation (``top_rtm_rollback`` restarts both harts by one
RESTART write that the firmware makes on the test's command); a parity error of the leading hart
while the trailing hart cannot take its trigger (halted, not started, in a rollback: the stop of
the leading hart); faults through the LVQ
(``err_load_4``); context-queue pops, uncached loads and atomics to external memory (AXI
exclusives) under the mode (of the device loads only the interrupt handler's reads of mtime and
T_CLAIM in ``top_rtm_irq``); reads of mip through the LVQ (Spike's own timer sets its timer bit, so
``rtm_work_amo``, compared with Spike, does not read mip); the restart of the trailing hart some
cycles after the leading hart's (the chapter leaves a restart of one hart alone undefined); the
latency from the trailing hart's W cycle to the kill and to the mismatch event (the W cycle of a
mismatching instruction has no record and no port shows it: the tests report the cycles from the
event to the rollback records); the pair IPC of a pair alone and of two pairs without interrupts
(the figures are of the tests' runs, with four harts sharing the core).

Runs of these tests (seed 1, server-main; ``make test TESTS=top_rtm``):

* ``Cfg.rtm`` = 1 (server-main), the revision that added the mode: all nine pass. ``top_rtm_base``: 63,672
  records of each hart of pair (1,2), compared with each other and 63,616 of them with Spike
  (each hart), 1,672 stores of each thread written once over AXI, thread IPC 0.250 (harts 3 and
  4 alone: 0.250; four harts on the core), 7,319 commit points of hart 2 (8.7 records per
  interval; 7,315 at this revision, ``make test TESTS=top_rtm_base``). ``top_rtm_smoke``: 74,476 records of each hart of the pair. ``top_rtm_atomic``: 16
  AMO, 8 LR, 8 successful and 8 failed SC and 27 non-deterministic CSR read records of the
  trailing hart, the atomic words right. ``top_rtm_other_writer``: 1,281 buffer words rewritten,
  1,114 loads of the trailing hart after a rewrite that followed the leading hart's load.
  ``top_rtm_mismatch``: events of kinds 1, 2 and 6 at the expected PCs, each hart's rollback
  record 3 (trailing) and 2 (leading) cycles after each event, 42,618 records of the trailing
  hart compared with the leading hart's and with Spike, RTM_STATUS[0] 0x0000_0E03.
  ``top_rtm_csr_mismatch``: the kind-5 event at the read of minstret, the trailing hart's
  rollback record 3 cycles after it, RTM_STATUS[0] 0x0000_0D01. ``top_rtm_irq``: 18 interrupts
  of each hart of each pair at the same record positions, thread IPC 0.249 per pair.
  ``top_rtm_slack``: with hart 2 halted RTM_STATUS[0] LVQ 13 (a stall point, Q - 3), SCQ 0, lag
  63, equal to the lead in the retire streams; the largest lead 68 records and 14 LVQ entries.
  ``top_rtm_ctrl``: one mismatch (kind 4) and one
  rollback of each hart while the pair was out of step, none after the restart of both.
* ``top_rtm_rollback`` and ``top_rtm_csr_data`` (``make test TESTS="top_rtm_rollback
  top_rtm_csr_data"``, this revision's RTL): both pass. ``top_rtm_rollback``: 48 checks of its own passed; each ROLLBACK
  command's rollback records 4 (leading) and 7 (trailing) cycles after the pulse; the escalation
  57 cycles after the rollback event of the permanent fault, at its checkpoint; the first run kept
  26,469 records of each hart to that checkpoint (the leading hart 2 more, discarded without a
  record); 72,754 records of the trailing hart compared with the leading hart's and 72,698 with
  Spike over both runs; 1,749 stores of the thread, each written once over AXI; seven rollbacks of
  each hart, none in the rerun. ``top_rtm_csr_data``: the kind-5 and kind-4 events at their PCs,
  each hart's rollback record 2 (leading) and 3 (trailing) cycles after each event, RTM_STATUS[0]
  0x0000_0C02.
* Planted faults, each in a copy of this tree outside it: the store compare that never reports
  a mismatch (``idscp_rcv_pair``, the SCQ check) makes ``top_rtm_mismatch`` fail: no mismatch
  event in any of the three loops, no rollback, RTM_STATUS count 0, the pair's records differ.
  Two copies with two faults each, run with ``top_rtm_rollback`` and ``top_rtm_csr_data``: the
  leading hart's ROLLBACK command not routed to the pair (``idscp_rcv_top``) makes
  ``top_rtm_rollback`` fail (no rollback record at the first trigger, RCV_STATUS[2] five
  rollbacks), and the CSR write data left out of the CSR compare (``idscp_rcv_chk``) makes
  ``top_rtm_csr_data`` fail (a kind-4 event at the next record instead of kind 5 at the CSR
  write, the rollback to a later checkpoint); the leading hart's watchdog time-out not routed to
  the pair makes ``top_rtm_rollback`` fail (no record at the fifth trigger), and the mark's PC left
  out of the mark compare makes ``top_rtm_csr_data`` fail (loop 2's event at another PC, the
  rollback to a later checkpoint, the pair's records differ).

TCM subsystem (idscp_tcm_top)
-----------------------------

Test ``dv/unit/tcm`` (server-main and bring-up). One cycle engine drives the five ports, the TCMCFG
port and ``resv_clear_i`` and compares every output in every cycle with a reference model written
from the TCM chapter: reference memory with a SECDED flip mask per word, the arbitration rules
(decode, error answers, busy cycles, fixed priority, wait counters, limit L), reservations,
firewall window, register block and the DTCM event merge. Errors are injected by flipping bits of
the RAM model's array by hierarchical access; expected syndromes come from the parity-check matrix
of the common SECDED package.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test phase
     - Check / cover point
   * - Init engine, no grant before ``init_done_o``, every word zero without error
     - init (every port requesting during init), read-all (all ITCM rows, both banks)
     - ``init_done_o`` from edge D+1; ready 0 before; rdata 0, no event
   * - Fixed latency g+2 and tag on every port
     - all phases
     - response exactly at g+2, never otherwise; tag echo
   * - Reads, full and partial writes, error answers, random valid timing
     - random (20,000 cycles, rates 20..100 %, window and L reprogrammed under traffic)
     - grant vector per cycle, response data/error/poison/sc_fail, events none
   * - Priority ccd > cci > ext > cmpd > cmpi, anti-starvation
     - starve: L = 16 (ccd and cci constant), L = 8 and L = 40 (all five constant)
     - worst wait ext <= L+2, cmpd <= L+3, cmpi <= L+6 and cmpd >= L (printed)
   * - Read-modify-write busy g+1, AMO busy g+1 and g+2
     - busy (byte/halfword writes, ITCM lane RMW, nine AMOs, corner operands)
     - next grant of the RAM at g+2 / g+3; AMO results
   * - Firewall, window change timing, lock
     - firewall, random
     - error response, no write, ``err_fw_o`` at g+1 with hart and address; lock set-only
   * - LR/SC, reservation clears (writes of any port, AMO, SC, ``resv_clear_i`` winning over LR)
     - resv (directed and 6,000 cycles of contention on three words)
     - sc_fail and memory per the reservation rules; SC success and fail counts printed
   * - SECDED single and double errors, lane-selective poison, RMW/AMO on bad words, merge
     - secded (every bit position of both RAM kinds, directed doubles, both banks at once,
       random injection under 6,000 cycles of traffic)
     - corrected data, poison, events with src/sev/hart/addr/syndrome, order and drop of the
       merge; double-bit RAM read to event valid measured (printed, <= 2 cycles)
   * - TCMCFG registers
     - regs (reset values, strobes, denied writes, unmapped offsets, clamp), after each reset
     - read data and error per register; ``fw_window_o``
   * - Reset under traffic
     - reset (twice, once during the first grants after init)
     - outputs idle during reset, init again, model restarted

AXI subordinate (idscp_axis_top)
--------------------------------

Test ``dv/unit/axis`` (server-main and bring-up). AXI host model with random valid timing (W may
lead AW) and B/R back-pressure; TCM model (random grant, response exactly at grant + 2, error and
poison windows, out-of-range errors) and register-bus models (random ready and latency, in-order,
private writes and holes answered with an error) behind the DUT.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test phase
     - Check / cover point
   * - INCR / WRAP / FIXED, sizes 0..2, unaligned starts, random strobes, concurrent R and W
     - random (1,500 bursts up to 16 beats, 200 up to 64 beats)
     - every beat's TCM or register request in order (address, master, hart, op, be, data)
   * - DECERR for holes and external addresses, SLVERR for denied or poisoned accesses
     - random
     - RRESP/BRESP per beat and burst (worst), DECERR data 0, no port access
   * - BOOT_CTRL release, strap read-back
     - boot (start and after reset)
     - set only with WSTRB[0], never cleared by a write, cleared by reset
   * - Back-pressure on B and R, output stability
     - random with 10 % ready
     - valid and payload held until ready
   * - Reset under traffic
     - reset with 12 bursts in flight
     - outputs idle during reset; traffic afterwards
   * - Throughput and latency
     - 256-beat INCR TCM read and write
     - first TCM read >= AR + 2, R at grant + 3, 1.00 beat per cycle, B at last grant + 3
       (printed)

AXI manager (idscp_axim_top)
----------------------------

Test ``dv/unit/axim`` (server-main and bring-up). Seven random sources; AXI4 subordinate model with
random latency per transaction, random AR/AW/W ready, R beat gaps, out-of-order answers across IDs
and optional interleaving of R beats of different IDs, SLVERR/DECERR/RUSER-poison and late
(timeout) address classes. In the random phases the D-cache source also sends write-back bursts
(``Cfg.wb_dcache``: four beats on consecutive requests, with gaps, random strobes, none in some
beats, and WUSER poison) and the uncached source exclusive pairs (``Cfg.axi_exclusive``: an
exclusive word read, then, after its completion, the exclusive write of the same ID and
address); the subordinate model answers an exclusive access EXOKAY or OKAY at random.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test phase
     - Check / cover point
   * - AXI protocol: handshakes, WRAP refills, singles, writes, ID, outstanding limit
     - all phases
     - AR/AW/W fields per request, W order, no ID twice, <= ``Cfg.axi_outstanding`` on the bus
       and in the slot table, R/B ready constantly 1
   * - Segment table mapping, AxCACHE, AxPROT, registers
     - regs, random table programmed twice
     - address extension, cache/prot per attributes, register read data, strobes, errors,
       ``seg_attr_o`` at t+1
   * - Compute access to a closed segment
     - reset table phase, random
     - local completion with error (reads poison, rdata 0), no AXI transaction, event cause 4
   * - Response routing, error and poison
     - all phases
     - beat data, error, poison, last per source in AXI order
   * - Response timeout, late responses dropped
     - timeout phase (TIMEOUT = 300, later 200)
     - completion between TIMEOUT and TIMEOUT + 4, no response for late beats, event cause 3
   * - Error events
     - all phases
     - multiset of expected events (cause, write, source, hart, address), none lost
   * - No source starved
     - constant requests from all seven sources
     - worst wait per source (printed, <= 200 cycles)
   * - Latency
     - latency (one request at a time)
     - AR/AW at t+2, read beat at R + 2, write ack >= B + 2
   * - Timed-out ID table full: fatal event with the ID, held slot
     - silent phase (nine time-outs, the ninth finds the table full); table phase (eight
       entries, eight more time-outs with the table full); random phases (late responses)
     - table occupancy modelled from the time-outs and the final late responses; the event of a
       time-out with the table full is fatal, cause 5, with the whole ID (hart, syndrome
       [10:4]); a held slot counts as busy; near the edge of full (7 or 8 entries or a change in
       the last 4 cycles, random phases) either cause is accepted and counted
   * - Requests with other IDs keep flowing; blocked IDs wait
     - table phase
     - at least 300 requests of other IDs served with four held slots; none accepted with eight
       held slots; a request with an ID in the table not accepted until the retire, then
       accepted within 20 cycles
   * - XTAB register and the retire command
     - regs, table phase
     - XTAB reads (occupancy, full, held slots) exact at 0/0, 8/0, 8/4, 8/8 and 0/0 after the
       retire; writes without bit 0 or without strobe 0 retire nothing; after the retire at
       least 500 requests served, the retired IDs included

   * - Write-back bursts (server-main)
     - random phases; write-back hold phase (W not taken for longer than TIMEOUT = 100)
     - AW INCR, len 3, size 3, line-aligned address; four W beats with data, strobes, WUSER and
       WLAST on the fourth only; no other source accepted from the first beat to the fourth; one
       acknowledge, after the fourth beat's acceptance, also when denied (no AXI traffic) or
       timed out (cause 3)
   * - Exclusive accesses (server-main)
     - random phases
     - AxLOCK, AxCACHE ``0b0010`` (device ``0b0000``), EXOKAY of the R beat and of the B in
       ``exokay``; ``exokay`` 0 for OKAY, errors, time-outs, denials and every other request
   * - Reset under traffic
     - reset
     - outputs idle during reset, table back to reset values

Result (``make test TESTS=axim``, seed 1): see the AXI chapter, Verification status. On the RTL
before the write-back acknowledge was held for the burst's fourth beat the test fails in the
write-back hold phase (acknowledge after three of the four beats) and, without that phase, in
the random phases (a denied burst acknowledged after its first beat). On the first release's RTL
it fails at the first XTAB read (answered with an error).

Register bus fabric (idscp_rb_fabric)
-------------------------------------

Test ``dv/unit/rb_fabric`` (server-main and bring-up). Six random requesters (random master field,
several requests in a row without waiting), eleven responder models with random ready (also while
busy), a random number of requests held (1..6) and random in-order answer latency (1..8).

.. list-table::
   :header-rows: 1

   * - Feature
     - Test phase
     - Check / cover point
   * - Decode to the eleven blocks, holes of both segments, addresses outside
     - random (12 phases of 3,000 cycles, rates varied)
     - request forwarded unchanged to the right block
   * - Denial by port: private from cc/cmp, shared from ccp, private writes from ext/dbg
     - random
     - error, rdata 0, no block access
   * - One response per request, in order per requester, several outstanding
     - random
     - response equals the block's answer, after it
   * - Request held until ready, two queued per block, round robin
     - random, all requesters on one slow block
     - no request dropped or changed before ready; worst wait printed (limit 400 cycles)
   * - Ready and block valid from flops
     - every cycle
     - unchanged by the inputs of the same cycle
   * - Latency
     - latency (block ready at once, answer next cycle)
     - block request t+2, response t+4, denial t+2
   * - Throughput
     - back to back, blocks without back-pressure
     - requests per cycle per block printed; 1.0 expected (0.79 with latency 3)
   * - Private segment triplicated: one-copy upsets of every register of the private port and
       of every private block, with requests held by back-pressure, with a response
       held, and at random under traffic
     - upsets (directed), random with upsets (one cycle of four)
     - no output changes while a copy is forced; ``voter_flag_o`` high then and low in every
       other cycle; every check above holds; each register hit at least six times
   * - Reset under traffic
     - random
     - outputs idle during reset

Top-level test ``top_rb_unlisted`` (server-main and bring-up; shared top bench, firmware
``cc_boot_ext`` with ``crc_ext`` on hart 1): the offsets that no register occupies, in every
register block of the configuration, read through the AXI subordinate, and the debug port's
windows read through the APB port. Expected values from the register chapter and the unit
chapters only: an unassigned offset answers ``error = 1``, ``rdata = 0`` (register bus fabric
chapter), which the subordinate returns as SLVERR with that data (AXI chapter, AXI subordinate:
behaviour); an address the debug port does not assign answers PSLVERR with PRDATA 0 (debug module
chapter, APB port; memory self-test chapter, Registers). Each read is one single-beat word read
(ARLEN 0, size 2). Every offset is read twice: after the reset with the boot hold set (the
images loaded, before the release) and after the program has run (firmware values in the
segment table and the run controller, interrupt-controller registers written through the
subordinate with non-zero values), so that a block that answers an unlisted offset from a
register shows that register's data.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test phase
     - Check / cover point
   * - Unlisted offsets of every block: interrupt controller, timer, EMU, status and control,
       heartbeat; run controller, watchdog, context queue, TCM configuration, segment table,
       error injection, compute core and memory self-test (server-main: ``Cfg.recovery``,
       ``Cfg.zihpm``, ``Cfg.mbist``); the subordinate's own block. Per block: the word after
       each listed register and the three past the last, every offset 0x100..0xFFC whose low
       byte is a listed register's (0x104, 0x204, ..., 0xF04 for a register at 0x004: a
       decoder that ignores upper offset bits), the slots, banks, targets, windows and fields
       the chapters name as unassigned in the configuration (hart 0 and harts past N of the run
       controller, banks past B, target blocks past N, the redundant-thread offsets without
       ``Cfg.rtm``, DC_SCRUB, ROLLBACK and REMAP without their features, ...), and 0xFFC
       (server-main 4,074 offsets, bring-up 2,150)
     - before the release; after the program
     - SLVERR with RDATA 0 (check ``<block>_unlisted``); the failing offsets and answers are
       summed up per block
   * - Listed registers still answer: documented reset values (PRIO, PENDING, EDGE, BUSERR,
       MTIMECMP all ones, B_CTRL 0x1, IC_CTRL, DC_CTRL, QUIESCE_TIMEOUT 0x400, STAGE1, STAGE2,
       PRIV_BASE, PRIV_SIZE, STARVE, SEG[i] ``i | 1 << 17``, TIMEOUT 0x1000, RCV_ENABLE,
       RCV_INTERVAL, MBIST_STATUS with the array count, RESULT.present per array, BOOT_CTRL
       0x2, ...); after the program the firmware's SEG[8], SEG[9], RUN and RESTART_PC[1],
       BOOT_CTRL 0x3 and the written interrupt-controller values (absent sources read 0)
     - before the release; after the program
     - OKAY with the value (check ``<block>_listed``)
   * - Unassigned 4 KB windows of both segments (bring-up: the compute-core and memory
       self-test windows too); addresses outside every region of the subordinate
     - before the release; after the program
     - SLVERR with RDATA 0 (``seg_holes``: the AXI chapter's SLVERR for a register-bus error,
       the fabric answering holes inside a segment); DECERR with RDATA 0 (``map_holes``)
   * - Debug port: the module and system-bus blocks' holes, the hart block past hart N,
       0x300..0xFFF at every window register's low byte; the trace window past TR_AXI_WPTR
       (server-main) or all of it (bring-up); the memory self-test window's 0x40C and its
       byte addresses (server-main) or all of it (bring-up)
     - before the release; after the program
     - PSLVERR with PRDATA 0 (``apb_dm_unlisted``, ``apb_trace_unlisted``,
       ``apb_mbist_unlisted``); ID, HARTS, HALTED, SB_CTRL, HART_STATUS[0], the trace reset
       values and TR_CFG, the self-test registers (``apb_dm_listed``, ``apb_trace_listed``,
       ``apb_mbist_listed``)

Not checked by ``top_rb_unlisted``: writes to unlisted offsets (their error and that they
change nothing), byte and halfword reads through the subordinate, reads by the control core
and the compute harts (their access faults), the EMU records that the error responses raise,
and the registers whose value the bench cannot know (counters, MTIME_LO, status inputs) or whose
read has a side effect (T_CLAIM).

Results (``make test TESTS=top_rb_unlisted``, Verilator 5.052, seed 1): both configurations
pass. The error-injection block has K = 23 registers in server-main (INJ[19..22], the checkpoint
CSR words, listed; 350 of the 4,074 offsets are in that block), 9 in bring-up.

Status and control block (idscp_rb_status)
------------------------------------------

Test ``dv/unit/rb_status`` (server-main and bring-up) against a register model of the register
chapter (status and control): reset values, command pulses, compute and strobe rules, 20,000
random accesses from every master, reset under traffic; with the write-back D-cache
(server-main) the DC_SCRUB register (enable and interval, each byte with its strobe; an
unassigned offset in bring-up) and the clean-all and flush-all commands: their one-cycle pulses
in the cycle after the write (flush all when both are written), DC_CTRL[8] read as 1 in that
pulse cycle and while the D-cache's busy input, driven at random in the random traffic, is 1,
a command written while busy ignored (a directed sequence: a read in the clean-all's pulse
cycle, a flush-all after it, a command in the flush-all's pulse cycle; counts of the random
traffic's pulses, busy reads and ignored commands); in bring-up the command bits pulse nothing
and DC_CTRL[8] reads 0. Triplication: one-copy upsets of the
IC_CTRL enable (each copy, at 1 and at 0, in an idle cycle, with a read of IC_CTRL and with a
write that loads it), then of every register at random (one cycle of eight) while
``fabric_voter_flag_i`` is high in 5 % of the cycles; ``voter_err_o`` is checked in every cycle:
valid exactly in the cycle after a flag or an upset, ``ERR_SRC_RB_VOTER``, ``SEV_CORRECTED``,
other fields 0; no output changes while a copy is forced; the register model still holds.

Load-store unit and data cache (idscp_dc_top)
---------------------------------------------

Shared bench ``dv/dc`` (top ``tb_dc_tests``, package ``idscp_dc_tb_pkg``), built once per
configuration (``build/bench/dc_<config>``); each test folder holds a ``bench`` file naming it, its
configurations and its test body (``tb_dc_test_<kind>.svh``, compiled into the bench), and the run's
``+test=<name>`` selects the body (``dc``: random, ``dc_<kind>``: that kind). Tests ``dv/unit/dc``
(random), ``dv/unit/dc_order``, ``dv/unit/dc_errors``, ``dv/unit/dc_fence``, ``dv/unit/dc_flush``,
``dv/unit/dc_restart`` (a restart while the hart's refill fills a set another hart keeps hitting, a
restart with a parked device load, random traffic with restarts), ``dv/unit/dc_inject`` (every
injection kind, the store-update correction event, a poisoned fill whose load a restart cancels, a
killed poisoned DTCM load), ``dv/unit/dc_stupd`` (back-to-back store acknowledges updating cached
lines, the same word by every hart in a row, two lines of one set interleaved; prints the updates
per cycle), ``dv/unit/dc_victim`` (fills of an empty and of a full set, refills counted against
the victim rules, random replacement traffic), ``dv/unit/dc_victim_pace`` (server-main: four fills
of one set at the line-write register's pace), ``dv/unit/dc_lwr`` (the line-write register of the
fill path), ``dv/unit/dc_interleave`` (fill beats of up to four fills interleaved at full rate)
(server-main and bringup-min) and ``dv/unit/dc_stream`` (server-main); the fast-page pop path has
its own bench ``dv/unit/dc_ctq`` with a model of the context queue's view and a fast-page
responder with one slot per hart whose responses (``fp_rsp_t``, with the hart) come in any order
across harts (back-to-back pops of one hart, interleaved harts, killed pops, empty, not a
destination, one hart parked on an empty queue while the other harts' pops, status reads and
heartbeats complete; at most one fast-page request per hart outstanding), and with fast-page ready
held low: a presented request stays presented with its payload until accepted, each parked
fast-page access is sent exactly once with its address and direction, in its hart's program
order, and completed once with its own response, while the other harts' pops answered from the
peek and their cache hits (a cacheable segment with a line-fill responder) answer DONE, one
request accepted per cycle. Each cycle is played in
four phases: drive (requests in X only while ``lsu_req_ready_o`` is high, responses), commit
(every ``lsu_rsp`` answered in the same cycle with commit or kill), acceptance (random ready of
every responder), sample (handshakes, completions, error outputs).

* Pipeline model: per-hart program order; a PARKED, killed or trapped response kills the hart's
  younger requests in M and X (with ``hart_flush_i`` or with commit 0 in W) and replays them; a
  parked hart issues nothing until its completion; random ``lsu_cpl_ready_i``; random flushes of
  a hart by an older trapping instruction; a refetch delay after a kill or a completion.
* Responders: TCM data port (requests presented from the unit's output register; ITCM / DTCM
  image, random grant, response exactly two cycles after the grant; TCM loads complete PARKED
  through ``lsu_cpl``, AMO, LR / SC with one reservation per hart, poison by address, error answers);
  line fills (4-beat wrap, critical doubleword first, beats of different IDs interleaved, poison
  by doubleword, read error on every beat or shortened completion); store-buffer writes
  (acknowledges reordered across IDs, in order per ID, write error by address, the write
  performed at acceptance or only at the acknowledge); uncached loads; register bus and fast
  page (in order, error by address). Latency 1..40, random acceptance. Directed tests hold a
  fill's beats or the store-buffer acknowledges and give each its cycle; the fill beats of
  different fills can be delivered interleaved, one per cycle, round-robin over the fills with a
  due beat or at random among them.
* Reference: a byte memory with the history of every byte. A load byte must be the youngest
  older own store to it while that store is not acknowledged, or a memory value current at some
  cycle between the load's acceptance and its delivery, no earlier than the perform cycle of
  that own store and of every other hart's store committed at least two cycles before the load
  and not acknowledged then (other harts' overlapping loads wait). Store-buffer requests are
  matched to committed stores: oldest first per hart and port, merging of same-doubleword stores
  committed before the entry is presented, exact strobes and data, device stores unmerged and in
  order, register, uncached and atomic accesses only after commit and after the hart's stores
  are acknowledged.
* Expected status of every response from the unit chapter's status table (address region,
  segment attributes, TCM sizes, firewall window, injected errors); completions checked for
  data, fault and cause; firewall events in the cycle after a committed firewall fault (a store,
  AMO or SC to the ITCM or to the private DTCM window; an LR is a read), exactly one each and none
  otherwise;
  ``bus_err_irq_o`` once per write error; ``err_o`` events against the injected errors;
  ``idle_o`` never high while the hart has work in the unit; FENCE / FENCE.I completion rules,
  one invalidation at a time.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test
     - Cover points (printed ``cover`` lines)
   * - loads, stores of every size, AMOs, LR / SC, FENCE, FENCE.I to cacheable, non-cacheable and
       device memory, DTCM, ITCM, registers, fast page, fault regions; 1, 2, 3 and N harts;
       random latency, acceptance, reordering, kills and flushes, error injection
     - ``dc``
     - ``W <class> <status>``, ``cpl <class> [fault]``, ``fw_err``, ``bus_err_irq``,
       ``err_o SEV_DEFERRED``, ``ic_invalidate``
   * - store merging, forwarding (DONE), partial overlap (PARKED until the ack), other-hart
       overlap waits (cacheable, device, non-cacheable), fill overlapping an issued
       unacknowledged store, random traffic on few doublewords with a slow store port
     - ``dc_order``
     - ``merge directed``, ``forward directed``, ``uncached overlap directed``,
       ``fill vs store directed``
   * - SECDED single (corrected, DONE) and double (PARKED, refill) errors and tag parity errors
       injected into the D-cache RAMs (``u_array.g_bank[b].g_way[w].u_data_ram`` /
       ``u_tag_ram``); poisoned fills for a committed, a killed and a cancelled load (fault only
       if committed, logged, not allocated); fill read errors and shortened completions; write,
       uncached, register, fast-page errors; DTCM poison; precise faults and firewall events;
       AMOs and SCs to the ITCM and to the private window (fault 7, one firewall event each, the
       count checked against the directed list), an LR of each, AMO / SC to device and
       cacheable memory (fault 7, no event);
       LR / SC success and failure, reservation cleared by another hart's store, all AMOs
     - ``dc_errors``
     - ``ecc single``, ``ecc double``, ``tag parity``, ``poison committed``,
       ``poison killed / cancelled``, ``atomics directed``, ``fill error beat``,
       ``poison one hart``, ``fw atomic directed``
   * - FENCE with buffered stores, FENCE without, FENCE.I with and without I-cache busy and
       stores in flight, FENCE.I of every hart at once, random traffic with many fences
     - ``dc_fence``
     - ``fence directed``, ``ic_invalidate``
   * - kills and flushes at high rate; epoch change with an issued uncached load, an unissued
       one, a fill, a register access in flight and buffered stores; reset under traffic twice
     - ``dc_flush``
     - ``epoch uncached issued``, ``epoch uncached not issued``, ``epoch uncached presented``,
       ``stale ... issued after the epoch change``, ``epoch fill``, ``epoch register``,
       ``reset under traffic``
   * - streaming word loads, 20-cycle fill latency, no back-pressure, N harts and one hart over
       cold buffers; compared with 4 bytes/cycle
     - ``dc_stream``
     - prints ``STREAM 4-hart``, ``STREAM 1-hart`` and ``STREAM target 4.00 bytes/cycle:
       met|missed`` (a miss does not fail the test; it is a known issue)
   * - victim choice and allocation of the write stage (unit chapter): two fills of one empty
       set whose last beats come 1 to 8 cycles apart (beats of the two bursts interleaved on the
       fill port), then a load of each line; W status (DONE when the set holds the line, PARKED
       on a miss) and fill requests per line against a model of the set (two ways: both lines
       stay, one fill each; direct-mapped: the second fill replaces the first, which is filled
       again); prefetcher off, so every fill request is a refill. Full set: every way holds a
       line, two more lines of the set miss with their last beats 1 to 8 cycles apart
       (back-pressure on the fill port and on ``lsu_cpl``), then every line is loaded again;
       the model keeps each way's line and the round-robin pointer (the first victim may be any
       way, the chapter does not fix the pointer's start; every later one follows), W status,
       the way each fill is written to (data RAM row equal to the reference line), no line in
       two ways, fill requests per line, every word of every line loaded. Random loads and
       stores of every hart over Ways + 2 lines in each of two sets with back-pressure, kills
       and flushes, then every word loaded and no line in two ways
     - ``dc_victim``
     - ``victim two fills of one set``, ``victim two fills of a full set`` (8 each per
       configuration), ``victim random traffic``
   * - victim choice of fills of one set at the line-write register's pace (unit chapter, write
       stage and Fill path; server-main: two ways, four MSHRs): in each of eight rounds the four
       harts miss four lines of one set, the fills held until all are requested, then the beats
       interleaved one per cycle so that the four last beats come in consecutive cycles; the
       first line enters the empty register, the others wait in their MSHR entries and are taken
       lowest fill tag first (the write order the test derives and checks against the probe's
       grant order). The first two lines written take the two ways, the last two replace them in
       different ways (round-robin), no line in two ways, data RAM rows against the reference
       lines, the last two hit and the first two miss and are refilled into the two ways, fill
       requests per line. Probe on the arrays' write stage (``u_dut.u_array``): every fill
       grant with its set; required: in every round a grant 3 cycles after a grant of the same
       set (the closest the register allows: hold, write, show), and no grant in the valid-bit
       cycle or the write cycle of an earlier fill of the same set (the chapter's pacing gives
       none). The victim mark of a fill in its valid-bit cycle (mutation ``m14``) therefore never
       decides a victim; the test checks the victim choice in the cycle after it
     - ``dc_victim_pace``
     - ``victim pace round`` (8); prints the grants 3 cycles after a grant of the same set, the
       shortest distance and the grants in a valid-bit or write cycle
   * - line-write register of the fill path (unit chapter, Fill path): store-update bursts
       (acknowledges held, then released in consecutive cycles, timed from a measured
       acknowledge-to-RAM latency) keep a line waiting in the register after its last beat.
       Every MSHR in use and a further miss waiting: its request within 8 cycles of a line's
       last beat (the entry frees at the last beat), loads of the line whose M stage falls
       between its last beat and its array write answer DONE with the reference data, the line
       requested once. Store to the line acknowledged -4 to 12 cycles around its last beat, the
       line alone or behind a second fill that holds the register (the line waits in its MSHR):
       no load after the acknowledge returns the old bytes (reference model); a stale marking in
       or before the last beat's cycle drops the line, a written line was granted no later than
       the marking's cycle, a line whose last beat comes while the register holds the other
       fill in hold or write waits in its MSHR (written after that fill) and a marking in that
       wait drops it (reached at least once); at the end the data RAM holds the line
       with the store's bytes, requested once when written and merged, twice when dropped; both
       outcomes reached for markings after the last beat. Random traffic with interleaved beats
       and short acknowledge latencies
     - ``dc_lwr``
     - ``lwr hit in the register`` (4), ``lwr stale marking``, ``lwr stale marking behind a
       fill`` (17 each), ``lwr random traffic``; prints per run the last beat, the array write
       and the waiting miss's request cycle, and per stale run the marking, the outcome and the
       wait in the MSHR
   * - interleaved fills (unit chapter, ``fill_req`` and Fill path): min(N, ``Cfg.mshrs``) harts
       miss cold lines, the fills held until all are accepted and their beats then delivered in
       consecutive cycles, round-robin or in a random order (lines in distinct sets, or two in
       one set); the request's address is the load's doubleword, each load completes within
       F + 3 cycles of its fill's first beat, the other words of each line loaded while the beats
       arrive, every line in the data RAM with the reference data and requested once. Request
       timing: a miss's fill request presented in the cycle after its allocation (acceptance +
       3), fill latency 20, beats interleaved as they come. Streams of every hart with round-robin
       beats and the prefetcher on, random traffic with random interleaving
     - ``dc_interleave``
     - ``ilv round`` (10, or 12 direct-mapped), ``ilv round one set`` (2 with two ways),
       ``ilv request timing`` (4), ``ilv streams``, ``ilv random traffic``

Firewall events of compute AMOs and SCs (``make test TESTS=dc_errors``, both configurations
pass): the directed list of ``dc_errors`` (AMO and SC to the ITCM and to the private window, an
LR of each, AMO / SC to device and cacheable memory) matched 5 firewall events to its 5 taken
firewall faults; ``fw_err`` events over the whole run: server-main 35, bring-up 22. On the RTL
before an ITCM AMO or SC carried the firewall flag, both configurations failed at ``fw-err`` for
the ITCM AMOs and SC (no firewall event) and at ``fw-atomic`` (2 events for 5).

Not covered in this bench: ``dc_enable_i`` = 0, changes of the segment table or the firewall
window under traffic (both run at the top level: ``top_rand_mt_dcoff``, ``top_seg_fw``), the
starvation guard of ``lsu_req_ready_o`` (not observed directly), TCM
anti-starvation against other masters (the TCM model has only this port), prefetch behaviour
beyond its effect on bandwidth; an invalidate-all, a restart and a poisoned beat while a line
waits in the line-write register or in its MSHR are reached only by the random phases, not
timed on purpose. The line-write register's windows of ``dc_lwr`` are short (the register held
a line 6 to 13 cycles; 0 to 6 loads per run had their M stage in it), and its 8-cycle bound
for the waiting miss's request assumes the replay waits at most three cycles for X (the chapter
fixes no replay latency); the bound of ``dc_interleave`` on the completion after the critical
beat (F + 3 cycles) is likewise the bench's, the chapter fixes no early-restart latency. The D-cache bench has no covergroups: its cover lines are
counters printed by the testbench.

Instruction cache parity (idscp_ic_top)
---------------------------------------

Testbench ``dv/unit/ic_parity`` (top ``tb_ic_parity``), server-main and bringup-min, written from
the I-cache chapter. One hart fetches blocks (a miss waits for its ``refill_done_o`` pulse and
looks the block up again); a memory responder accepts every refill request, checks its fields
(``MEM_SRC_IC``, tag 0 or 1, the missed block's address, burst, size 3, privileged, instr) and
answers four beats, critical doubleword first and wrapping, from a memory whose doublewords are a
function of their address. The injection controls are cleared at the edge after their done
pulse, as the injection register does. Each phase arms the injection of one refill of a cold
line and fetches a block of it. Reading taken: a way whose tag has a parity error is a miss on
that way, not the hit way, so its data is not checked.

.. list-table::
   :header-rows: 1

   * - Feature
     - Phase
     - Check
   * - tag parity error (codeword bit TagW, the parity bit; and tag bit 0): miss on that way,
       line invalidated and refetched into the cache, corrected record
     - ``tag parity bit``, ``tag bit 0``
     - two AXI reads of the line (refill, refetch) and none later; one done pulse; one
       ``err_o`` event one cycle after the answer of the lookup that found the error: src
       ``ERR_SRC_IC``, ``SEV_CORRECTED``, hart, block address, syndrome 0b0001 (bit 3 0 with
       one way); the fetched block's data; every block of the line then hits with its data
   * - data parity error of either half (bits 40 and 3)
     - ``data bit 40``, ``data bit 3``
     - as above, syndrome 0b0100 and 0b0010
   * - tag parity and data parity error written by the same refill beat
     - ``tag parity bit and data bit 3``
     - as above, syndrome 0b0001 (the data of a way that does not hit is not checked)
   * - two lines of one set (two ways only), each with a tag parity error
     - ``way of the first line``, ``way of the second line``
     - opposite syndrome bit 3 (the chapter does not say which invalid way a refill takes); the
       first line still hits after the second's refetch

Not covered here: refill bus errors, the disabled mode, invalidation, epoch changes, several
harts (the front-end tests run the cache with the pipeline), double flips in one parity group
(undetected by design), and a lookup of a clean line while the other way of its set holds a tag
with a parity error (a probe of it, not kept as a test, answered a miss on this revision and
refetched the line into the failing way; the line then sat in both ways and the next lookup
failed the cache's ``WayHitOneHot0`` assertion).

Instruction cache check walk (idscp_ic_top)
-------------------------------------------

Testbench ``dv/unit/ic_check`` (top ``tb_ic_check``), server-main and bringup-min, written from
the I-cache chapter (Check walk), on the harness of ``ic_parity``. Errors are planted where no
lookup looks: a refill with an armed injection control whose hart changes its epoch before the
refill completes, so the line is written and made valid without a ``refill_done`` pulse and is
never looked up again. For every walk (``check_i`` in cycle c0) the bench checks
``check_busy_o`` high from c0 through the cycle of the last check and low after it,
``req_ready_o`` low in every walk read cycle and only then or in refill beat write cycles,
``Sets * 4`` reads one per cycle except the beat write cycles, and exactly the expected
``err_o`` events, each two cycles after its read: src ``ERR_SRC_IC``, ``SEV_CORRECTED``, hart 0,
the stored tag of the lowest failing way with the set and doubleword, syndrome bits 0 (tag),
2:1 (data groups), 3 (way 1 only) and 4 (the walk); afterwards a line with an error misses once
and is refetched, every clean line hits without a read.

Phases: an empty cache and clean lines in the first, a middle and the last set (no event);
planted errors (data bit 5 and parity bit 65 at doublewords 2 and 3, tag bit 0 found at
doubleword 0 with the flipped tag in the address, tag parity bit and data bit 40 in one line:
one event, the way invalid for the rest of the set; with two ways, data errors in both ways of
a set at one doubleword: one event with way 0's address and syndrome bit 3 0, and a tag parity
error in way 1 beside a clean way 0: syndrome bit 3 1); a walk started with a refill in flight
and its hart's retry lookup waiting (accepted in the cycle after the last read, a hit) and a
second ``check_i`` in the middle (ignored); an invalidation during the walk before it reaches a
planted error (no event). Result (``make test TESTS=ic_check``): both configurations pass
(server-main 299 checks, 5 walks, 6 events). ``rb_status`` checks the IC_CTRL check command
(one pulse in the cycle after the write, reads 0) and the busy bit read back (``make test
TESTS=rb_status``: both configurations pass). On the RTL before the walk neither test builds
(no ``check_i`` port, no ``ic_check_o``).

Run controller (idscp_rc_top)
-----------------------------

Testbench ``dv/unit/runctl`` (top ``tb_runctl``), server-main and bringup-min. One engine drives
each cycle at the falling clock edge: a register-bus request (directed queue or random, requests
back to back or with gaps), the status of every hart from a hart model, and reset. A hart model
raises ``quiesced`` a chosen or random number of cycles (0..80) after ``quiesce_req`` rose, or
never (to force the timeout); outside a sequence ``quiesced`` and the other status bits are
random. Every cycle all outputs are compared with a cycle-accurate reference model written from
the run-controller chapter and the register chapter: response exactly one cycle after each
request, read data and error flag, ``rc_ctrl_o`` (run, quiesce_req, restart pulse and
restart_pc, epoch, rollback pulse), ``resv_clear_o``, ``irq_o`` and ``err_o``. Mismatches are
counted per phase and check; the test fails at the end if there is any, or if a coverage goal was
not reached. Offset 0x008 is ROLLBACK with ``Cfg.recovery`` (server-main) and a hole without it
(bringup-min), where no rollback pulse may ever be seen.

.. list-table::
   :header-rows: 1

   * - Feature
     - Phase / check
     - Cover point
   * - Reset values of every register, STATUS from ``rc_status_i``
     - ``reset values``
     - all offsets 0x000..0x0FC read
   * - Error response for every offset that is not a register (reads and writes), no side
       effect
     - ``non-register offsets``, random
     - error responses (> 100)
   * - RESTART_PC / STATUS slots of hart 0 and of harts above N: error, no aliasing
     - ``slots of hart 0 and harts above N``
     - each slot written and read
   * - RUN bits: bit 0 and bits above N read 0, strobes, ``run`` from the cycle after the write
     - ``RUN bits``, random
     - every bit pattern of one hart
   * - Byte strobes on QUIESCE_TIMEOUT and RESTART_PC, writes to STATUS ignored
     - ``byte strobes``
     - strobe patterns 0000, 0101, 1010, single bytes
   * - Restart sequence: epoch + 1 and ``quiesce_req`` in the cycle after the write, restart
       pulse with ``restart_pc`` (bit 0 forced to 0) and ``resv_clear_o`` in the cycle after
       ``quiesced``, ``quiesce_req`` low and EVENT done bit in the following cycle
     - ``restart, quiesced`` (delays 0..5, all harts, RUN clear)
     - restarts (> 100), quiesced already at the write
   * - RESTART writes during a sequence ignored, accepted again in the cycle after it
     - ``restart during a sequence``, random
     - command in the quiesce state and in the restart-pulse cycle
   * - Epoch wraps
     - ``restart during a sequence``
     - five sequences of one hart
   * - RESTART bits 0 and above N do nothing
     - ``RESTART bits of harts that do not exist``
     - 30 cycles without a sequence
   * - Quiesce timeout: default 0x400, 1, 2, 3, 7, 10; EVENT timeout bit, ``err_o`` fields,
       several harts in one cycle (lowest hart id reported, every EVENT bit set), timeout 0
       disabled for 3000 cycles
     - ``quiesce timeout, ...`` phases, random
     - timeouts (> 50), several harts timing out in one cycle
   * - Cases the chapter specifies, each in its own phase: ``quiesced`` in the expiry cycle
       (quiesced wins), EVENT set and W1C in one cycle (set wins)
     - ``quiesced in the cycle the timeout expires``, ``EVENT set and W1C in the same cycle``
     - both reached
   * - EVENT W1C with strobes 0000, 1100, 0001, 0010
     - ``EVENT W1C strobes``
     - EVENT writes (random as well)
   * - Byte and halfword addresses (``addr[1:0]`` != 0, strobe at the byte), as the control
       core sends them
     - ``sub-word addresses``
     - reads and writes of QUIESCE_TIMEOUT, RESTART_PC, RUN
   * - RESTART write with strobe 0 clear: sets nothing (W1S, honours strobes)
     - ``RESTART write without strobe 0``
     - strobes 0000 and 1110
   * - ROLLBACK (``Cfg.recovery``): W1S command, bit h pulses ``rc_ctrl_o[h].rollback`` for one
       cycle in the cycle after the write (strobe 0 selects the hart bits; bit 0 and bits above N
       ignored), reads 0 from every master, no other effect (RUN, sequences, EVENT unchanged);
       back-to-back writes, byte and halfword addresses, writes during a restart sequence, a
       reset in the pulse cycle
     - ``ROLLBACK commands``, ``ROLLBACK strobes and sub-word addresses``, ``ROLLBACK during
       restart sequences``, ``ROLLBACK and reset``, random (ROLLBACK reads and writes)
     - pulse cycles (> 100), pulses of several harts in one cycle, pulses during a sequence,
       hart bits written without strobe 0 (> 10); in bringup-min no pulse
   * - Reset in the middle of a sequence, in the restart-pulse cycle with a request in flight,
       in the cycle after a timeout expiry; a clean sequence after reset
     - ``reset during a sequence``, random resets every 8,000..30,000 cycles
     - resets during a sequence (> 2)
   * - Random traffic: 200,000 cycles, request rate 20..95 %, random hart delays, random
       timeouts (also changed during a sequence), random resets
     - ``random``
     - cycles with several sequences running
   * - Triplicated registers: one-copy upsets of a run bit (each copy, each hart), of restart-PC
       bits before and during a sequence, of wait-counter bits in a sequence, of the state and
       epoch, of QUIESCE_TIMEOUT and of a wait-counter bit past the timeout in one copy, of the
       timed-out flag, of EVENT, of the response, of the voter event register and (server-main)
       of the ROLLBACK pulse register, idle and in a pulse cycle
     - ``upsets: ...`` phases; ``random with upsets`` (60,000 cycles, an upset at a random
       register, copy and bit every 2..40 cycles)
     - no output changes while a copy is forced (``outputs under a forced copy``); every
       reference check holds; ``voter_err_o`` valid exactly in the cycle after each upset,
       ``ERR_SRC_RC_VOTER``, ``SEV_CORRECTED``, other fields 0; each register of the unit hit
       (25 in server-main, 16 in bringup-min)

``err_o`` is checked in the restart-pulse cycle of the timed-out hart, as the chapter fixes it.
Random traffic includes RESTART writes without strobe 0, W1C writes that collide with a
hardware-set EVENT bit, ``quiesced`` rising in the expiry cycle and QUIESCE_TIMEOUT writes during
a sequence.

Results
~~~~~~~

``make test TESTS=runctl`` (seed 1): server-main and bringup-min pass (8,106,689 and 4,873,307
checks, 2,929 and 2,922 upsets; server-main 3,984 cycles with a ROLLBACK pulse, 749 of several
harts, 1,434 during a restart sequence); every coverage goal is reached. Each check category
except the upset ones was seen to fail on a scratch copy of the test with one expected value changed and on
scratch copies of the RTL with one-line faults (not part of the suite); the voter event check
fails on a copy of the RTL whose voter event leaves out the per-hart registers' disagreements.
The ROLLBACK checks fail on scratch copies of the RTL whose ROLLBACK ignores strobe 0 (640
mismatches), answers offset 0x008 with an error (11,046) or also pulses the next hart (3,303).

Error management unit (idscp_emu_top)
-------------------------------------

Test ``dv/unit/emu`` (server-main and bringup-min), written from the unit chapter and the
register chapter against the reference model's EMU (``dv/ref/idscp_ref_emu.sv``, a cycle-free
class; the bench applies the chapter's latencies). Stimulus: events on every port of
``events_i`` (several in one cycle, to one bank and to several), register traffic of every master
(control core, compute hart, AXI subordinate, debug), injection-register writes and ``inj_done_i``
pulses, resets under traffic.

.. list-table::
   :header-rows: 1

   * - Feature
     - Check
   * - Same-cycle events from many ports to one bank: highest severity wins, lowest port on a tie
     - record fields, overflow set by every other event of the cycle
   * - Overwrite by severity, overflow when not kept
     - B_STATUS after every event
   * - Corrected counters (all corrected events of a cycle added at once), saturation, threshold
     - B_CE_COUNT, SUMMARY, ``irq_o``
   * - W1C clear racing a new event of the same bank
     - the event stays recorded
   * - Bank enables, uncorrected and fatal outputs
     - ``err_uncorrected_o``, ``err_fatal_o`` every cycle
   * - Injection registers: armed, done, self-clearing, write in the done cycle
     - ``inj_o`` every cycle, register read-back
   * - Access rules per master
     - writes by masters other than the control core ignored (EMU block) or answered with error
       (injection block)
   * - Latency
     - an event on ``events_i`` gives a valid record (read back) and ``irq_o`` two cycles later,
       in every bank
   * - Record sequence number (B_STATUS[23:16]): one increment per cycle in which the record
       changes (event written, overwrite, overflow 0 to 1, clear of a bit that reads 1), none for
       an event meeting an overflowed record; wrap after 256 changes
     - B_STATUS read data every read; cover points ``seq_wraps``,
       ``event_meets_overflowed_record``
   * - Stale clear: a clear with another number or without strobe 2 is ignored and counted in
       EMU_STALE_CLEARS (saturating, read only); an event between firmware's read and its clear
       stays in the record
     - B_STATUS and EMU_STALE_CLEARS; cover points ``clear_stale``, ``clear_stale_meets_event``,
       ``clear_stale_no_strobe2``, ``clear_stale_record_empty``
   * - Same-cycle cases: a matching clear in the intake cycle of an event (clear first, number
       decided before the event); the read's cycle and an event in the same cycle
     - record and number after each case; cover point ``clear_matching_meets_event``
   * - 7-bit injection indices ([8:2], [15:9]; bit_a[6] in byte 1): 64, 65 and 127
     - ``inj_o`` every cycle, register read-back, byte strobes
   * - Voter event fed back: the bench connects ``voter_err_o`` to
       ``events_i[ERR_PORT_EMU_VOTER]`` as the complex does (its stimulus never drives port 18)
     - ``voter_err_o`` every cycle: valid exactly in the cycle after each upset, with source 14,
       corrected, other fields 0, never without an upset; the model takes that event on port 18
   * - One-copy upsets (a bit of one copy forced from a falling edge to the next rising edge,
       ``idscp_emu_upset_paths.svh``): event input registers (valid and payload, port 18
       included), record fields (address, syndrome, severity, source, hart), record valid and
       overflow, control, threshold and threshold flag, corrected counter and increment,
       sequence number, stale-clear counter, response registers of both blocks, an injection
       control, the error outputs and the voter register itself; each copy in turn, in a cycle
       without other stimulus, then 30 upsets in cycles that load the register, then upsets
       under the random traffic (one in 64 cycles)
     - every output against the model in every cycle (no record lost, invented or changed,
       counts unchanged but for the voter event's own count); exactly one voter event per
       upset; the voters' bank, emptied before, read back with a valid corrected record of
       source 14 three cycles after the upset; every register of the hit banks and the
       injection register read back; cover points ``upset_intake``, ``upset_record``,
       ``upset_control``, ``upset_counter``, ``upset_sequence``, ``upset_injection``,
       ``upset_voter``, ``upset_loaded``

Result (``make test TESTS=emu``, seeds 1, 2 and 3): both configurations pass (seed 1,
server-main 82,077 cycles, 1,887,771 ``inj_o`` comparisons (K = 23 registers a cycle), 1,039
upsets and as many voter events, none missing or extra in 82,077 ``voter_err_o`` comparisons;
bring-up 75,315 cycles and 1,060 upsets); the latency is 2 cycles; in each configuration the 90 directed upsets (30
registers, three copies each) give one voter event each and the voters' bank's record of source
14. On the first release's RTL the test fails (EMU_STALE_CLEARS answered with an error, bit_b
read back from [13:8]); on the revision before triplication the upset phase cannot be built
(the registers have no copies). With planted faults on copies of the RTL (server-main, seed 1)
it fails: ``voter_err_o`` tied to 0 and the event driven without its register (``voter_event``),
the banks' disagreements left out of the event (``voter_event``, ``upset_voter_once``, the voter
bank's read-back), every triplicated register reduced to one plain flop (read-back of a count
and ``irq_o``: an upset of an input register's valid bit invents an event).

Context transfer queue (idscp_ctq_top)
--------------------------------------

Test ``dv/unit/ctq`` (server-main and bringup-min) against the reference model's queue
(``dv/ref/idscp_ref_ctq.sv``: transfer state, overflow bit, words, per-hart read counts, the
waiting-pop slot of every hart, the round-robin pointer of their answers and the passed-over
flag), compared in every cycle. The bench drives register-bus pushes with random gaps (a push
refused on a full queue is presented again, as firmware does after the bus error), hit-path
pops the way the load-store unit makes them (word[0] in M, word[1] when the hart's previous pop
is in W, commit in W), fast-page pops, status reads and heartbeat writes with at most one
request per hart outstanding, and ``hart_cancel_i``.

.. list-table::
   :header-rows: 1

   * - Feature
     - Phase or check
     - Cover points
   * - Push into a full queue: error in t + 1, not queued, words to push unchanged,
       STATUS.overflow sticky; CMD bit 2 alone and with bits 0 and 1; abort clears overflow;
       CONFIG keeps it; the level of the push's own cycle decides (a pop in the same cycle
       gives room only from t + 1); ``rb_req_ready_o`` constant 1
     - ``full_queue``, every random transfer; ``rb_ready`` and ``a_rb_ready``
     - ``push_full_refused``, ``push_full_meets_pop``, ``push_full_overflow_set``,
       ``push_retried``, ``cmd_clears_overflow``, ``abort_clears_overflow``,
       ``config_keeps_overflow``
   * - Per-hart waiting slots: ``fp_req_ready_o`` low only for a request of a hart whose slot
       is not EMPTY or in the cycle after a passed-over slot; responses name their hart;
       answers to ready slots one per cycle in round-robin order, behind a new request that
       takes the response register; a waiting pop with a pop error keeps it (ERROR) until
       answered
     - ``waiting_slots`` (every hart waiting, words one at a time, status and heartbeat of other
       harts, abort and cancel of several waiting pops), random phases; ``fp_ready``,
       ``fp_rsp_hart``; concurrent assertions ``a_fp_wait_own_hart_only`` and
       ``a_fp_other_hart_accepted`` (from the ports and the model's passed-over flag: a request
       is held back only while its own hart has a pop outstanding or in the cycle after a
       passed-over slot)
     - ``fp_slots_two_waiting``, ``fp_slots_all_waiting``, ``fp_slots_round_robin``,
       ``fp_slot_behind_new``, ``fp_slot_error_kept``, ``fp_response_out_of_order``,
       ``fp_request_beside_waiting_pop``
   * - Passed-over slot: a ready slot passed over for an accepted request in cycle t holds every
       request in t + 1 (``fp_req_ready_o`` = 0 for every hart, hart 0 included) and is answered
       in t + 1; other harts' traffic in every cycle neither keeps a ready pop from its answer
       nor holds one of their requests more than one cycle
     - ``passed_over`` (shared stream and broadcast: hart 1's pop waits on its empty view while
       harts 2 to N and hart 0 send CTQ_STATUS, HEARTBEAT and erroneous requests in every cycle;
       each word pushed in cycle p must give hart 1's response by p + 3,
       ``passed_over_bound``; no request held more than one cycle, ``passed_over_held``), random
       phases; ``fp_ready``; concurrent assertions ``a_fp_hold_all`` and, from the ports alone,
       ``a_fp_held_one_cycle`` (a request of a hart without a pop outstanding is held at most
       one cycle)
     - ``fp_requests_held``, ``fp_held_bad_hart``, ``fp_passed_over_answered``
   * - Broadcast and shared stream, every destination mask and word count, an abort
       mid-broadcast after one hart has consumed half the context, reset under traffic
     - ``broadcast``, ``shared``, ``every_mask``, ``abort_mid_broadcast``, ``random``
     - ``abort_mid_broadcast``, ``progress_transfer_done``, ``reset_under_traffic``
   * - Upsets forced for one cycle into one copy (copy_a_q, copy_b_q or copy_c_q) of the
       queue's ``idscp_tmr_reg`` instances (42 in server-main, 26 in bringup-min): results never
       change and every upset gives one corrected ``ERR_SRC_CTQ_VOTER`` event
     - ``upsets``
     - ``upset_event``

Result (``make test TESTS=ctq``, default seed): both configurations pass with no mismatch in
any category (server-main: 85,580 cycles, 8,892 pushes, 7,736 hit-path and 5,729 fast-page
pops, 1,327 upsets; bringup-min: 22,430 cycles, 2,159 pushes, 1,271 hit-path and 1,194
fast-page pops, 382 upsets). In ``passed_over`` every pushed word reached hart 1 in p + 3 (a
pass-over each time: 12 words in server-main, 8 in bringup-min); in the other phases a
passed-over slot with a request on the bus was seen 30 times in server-main and once in
bringup-min. Other seeds were not run for this revision.

Interrupt controller and timer (idscp_intc_top)
-----------------------------------------------

Test ``dv/unit/intc`` (server-main and bringup-min) against a cycle-accurate model of the chapter
(``dv/ref/idscp_ref_intc.sv``): random level and edge traffic on all sources at times unrelated
to the clock, priorities, thresholds, claim and complete races between targets (claims in
consecutive cycles from different targets), enables changed under traffic, per-master access
rules (a compute hart only its own target block, MTIMECMP and MSIP), the store bus-error latch,
MTIME writes, resets under traffic. Measured (``make test TESTS=intc``): input change to
``meip_o`` 6 cycles (the input filter's sample included), register write to ``meip_o`` 3, claim
to ``meip_o`` falling 5, claim to the next accepted claim 3.

Upsets in the same test (Triplication in the chapter): one bit of one copy of an
``idscp_tmr_reg`` is forced for one cycle (force at a falling edge, release at the next rising
edge). A directed phase hits each of 36 registers (tb_intc_upset_paths.svh: filter samples,
previous value, pending, in service, owner, priorities, edge bits, enables and thresholds of
targets 0 and N, BUSERR, the four claim-in-flight registers, both response registers of each
block, stage-1 and stage-2 search registers of targets 0 and N, mtime halves and carry, compare,
MSIP, compare stage and mtip registers, the voter event register) twice in each copy under
random traffic; the random phase adds an upset every 21 cycles on average. The model is not
told: every output must stay the model's (no dropped or invented interrupt, claims and
responses unchanged), and ``voter_err_o`` must carry exactly one event (``ERR_SRC_INTC_VOTER``,
``SEV_CORRECTED``, other fields 0) in the cycle after each upset and none in any other cycle.
Synchronizer stages (single ``idscp_sync`` flops): 400 one-cycle flips of either stage of a
random source whose input stays at a random level, under register traffic, with the model not
told (no visible change, no event); and flips of either stage at each of six offsets around an
edge pulse of the minimum width (three samples), with the model given the wrong sample: the
claim returns the source and the claim after its complete returns nothing (no pulse lost, none
invented). The synchronizer's delay assertion is switched off (``$assertoff``) for the four
edges after a flip; Verilator ignores the scope of ``$assertoff``, so every concurrent assertion
of the unit is off in those edges (the model's checks still run).

Watchdog (idscp_wdt_top)
------------------------

Test ``dv/unit/wdt`` (server-main and bringup-min) with a model of the chapter: ``clk_aon`` at
10 ns and 7.3 ns against ``clk_core`` at 2.5 ns in random phase, the resets asserted together and
released separately in random order; stage-1 and stage-2 limits, monitored mask, heartbeat flags
set only by their hart (``hb_set_i`` and compute writes to the heartbeat block; other masters'
writes ignored), kick only through the watchdog block, lock, STATUS W1C, ``timeout_irq_o``,
``reset_req_o``, ``err_o``. Directed: a kick swept across the stage-1 expiry edge (the same-edge
case must occur: the expiry stands and the count restarts), a STATUS clear on the expiry edge,
heartbeats of one hart in every cycle (none lost), every register under lock, enable and
disable; then a random phase and resets under traffic. Result (``make test TESTS=wdt``, seed 1):
both configurations pass, and so do seeds 2 and 3 (``make test TESTS=wdt SEED=<n>``; 254,600
checks in server-main at seed 3, the phases below included).

The same test covers the always-on domain independent of the core reset:

* RESET_CAUSE: STAGE2 and MISSED set at a stage-2 expiry (the monitored harts without their
  flag), COUNT incremented when the reset request falls, saturating at 255 (258 watchdog resets
  in a row), each field cleared by its own strobe only, not affected by lock; a core reset
  without a request counts nothing.
* Reset request handshake: a SoC model answers ``reset_req_o`` with ``rst_core_ni`` alone after 0
  to 20 clk_core cycles at a random phase, for a random time (pulses of 1 to 3 ns, shorter than a
  clk_core cycle, included). A monitor checks every fall of ``reset_req_o`` with ``rst_aon_ni``
  high: 3 to 4 clk_aon cycles after ``rst_core_ni`` fell. The first access after the release is
  accepted within 4 to 5 clk_aon plus 3 to 4 clk_core cycles.
* Kept through ``rst_core_ni``: the counter (stage 1 expires on the kick's schedule after the
  core reset, no second stage-2 request without a kick), CTRL, the lock, the limits, MONITOR,
  FLAGS, STATUS and RESET_CAUSE; a stage-2 expiry while the core domain is in reset sets STATUS
  and RESET_CAUSE without a request or an event.
* Core reset alone under traffic (eight trials: accesses of every kind, heartbeat-block
  accesses and pulses, limits far above the trial's length), at a random time and phase: the
  access in flight is found in the registers as a whole or not at all, heartbeats in flight set
  their flag or are dropped (FLAGS within bounds), no event and no response from before the reset
  after it, the block works afterwards.
* Always-on reset alone (six trials, under WDT traffic, half of them with the request high):
  every register at its reset value, the request cleared, an access outstanding at the reset
  answered with error and rdata 0, heartbeats sent during the reset set their flags afterwards,
  the first access accepted 3 clk_aon plus 3 to 4 clk_core cycles after the release.
* Upsets (phase "upsets", twelve stage-1 periods per clock ratio: monitored harts, some flagged,
  a limit of 320 clk_aon cycles): one bit of one copy of a triplicated register, or one
  synchronizer stage, flipped from a falling edge of its clock to the next rising edge, every
  entry of ``dv/unit/wdt/idscp_wdt_upset_paths.svh`` in turn (the always-on counter, CTRL.enable
  and lock, STATUS, the limits, MONITOR, FLAGS, RESET_CAUSE, the expiry state, the reset request,
  the event bits, the voter flag; the core half's registers; both sides of the cells and of the
  crossing resets; synchronizer stages of both kinds of ``idscp_sync`` flop and of
  ``idscp_reset_sync`` in both domains), under WDT reads and heartbeat FLAGS reads, 30 clk_aon
  cycles apart. Expected from the chapter: every period's stage-1 check of the model (the
  time-outs of the unflagged harts, their events and interrupts in the windows, none of the
  flagged harts), every register read equal to the model, no reset request; a one-copy upset of
  a core-domain register gives exactly one voter event in the next cycle, one of an always-on
  register exactly one, 4 to 5 clk_core cycles after the clk_aon edge that ends it; a flipped
  synchronizer stage none. In each period one synchronizer flip in a quiet window: no port
  changes for 4 clk_aon plus 8 clk_core cycles, back-to-back heartbeat FLAGS reads equal to the
  model. Then synchronizer flips on the edges of a crossing: the access request stages (clk_aon),
  the read-data request and the access acknowledge (clk_core) flipped at ten delays after the
  acceptance of a STAGE1 write, so that flips meet the rising and the falling edge of the level:
  the write executes once (one response within the bounds, the read-back equal to it), no voter
  event. Outside this phase no voter event may occur.

On the first release's RTL (with the scan-test input left unconnected, which that RTL lacks) the
test fails: RESET_CAUSE reads are answered with an error, ``reset_req_o`` stays high after a core
reset, and the RTL assertion ``a_rdata_in_flight`` of ``idscp_wdt_core`` fires in the first core
reset alone. Not run: a set or a count by the hardware at the same clk_aon edge as a clearing
write of RESET_CAUSE (no directed sweep), expiry events collected in the core half kept through
an always-on reset alone.

Test ``dv/unit/wdt_xrst`` (server-main and bringup-min, its own bench): a core reset while a
register access crosses (chapter, crossing resets and core-domain reset alone). ``clk_core``
2.5 ns, ``clk_aon`` 10 ns; the watchdog runs enabled with limits it never reaches and no
monitored hart. Each case writes STAGE1, STAGE2, CTRL (enable flipped, lock clear) or KICK with
random data and strobes; the write is accepted at each of the four ``clk_core`` edges of a
``clk_aon`` period, at two ``clk_aon`` phases, and ``rst_core_ni`` falls 20.1 to 37.1 ns after
the acceptance in steps of 0.5 ns (before the write's response), for 2 to 40 ``clk_core``
cycles (1,120 cases). Checks: a probe of the access cell's always-on port (``u_cdc_acc``:
``dst_valid_o`` and ``dst_ready_i`` at a ``clk_aon`` edge, ``dst_data_o``) finds every executed
word equal to the last accepted access not yet executed ({write, index, strobes, data}; for a
read the write flag and the index), each at most once; after the reset CTRL, STAGE1, STAGE2,
MONITOR, FLAGS, STATUS and RESET_CAUSE read back through the register port: the written
register holds the new value when the probe saw the write executed and the old one otherwise,
the others (CTRL's enable among them) are unchanged; no response without an accepted request;
the first access after the reset is accepted within 400 cycles and every response comes within
100 cycles of its acceptance.

Test ``dv/unit/wdt_xrst_cells`` (server-main and bringup-min, its own bench): a reset of one
domain alone while a word crosses any of the watchdog's five handshake cells (chapter, domain
crossings, crossing resets, core-domain and always-on-domain reset alone, voter events; the
cell's header). ``clk_core`` 2.5 ns, ``clk_aon`` 10 ns at two phases; ``rst_core_ni`` alone
(held 1 to 40 ``clk_core`` cycles) and ``rst_aon_ni`` alone (1 to 8 ``clk_aon`` cycles), each a
pulse of one rising edge included, asserted d ns after the time named and released at a falling
edge of its clock; d from 0.1 ns in steps of 0.5 ns over the crossing's window. Phases: a read
of STAGE1 accepted at each of the four ``clk_core`` edges of a ``clk_aon`` period, d up to
59.6 ns after the acceptance (access and read-data cells, both resets; 1,920 cases); a write of
STAGE1 under ``rst_aon_ni`` (960); the read under both resets together, ``rst_aon_ni`` released
first (power-on; d in steps of 2 ns, 240); a stage-1 expiry of a random set of monitored harts,
with or without a stage-2 expiry at the same edge, d up to 99.6 ns after the event cell
accepted the word (1,600); a heartbeat pulse of random harts, d up to 99.6 ns after the
heartbeat cell accepted the word (800); one copy of STAGE2 flipped for half a ``clk_aon``
cycle, d up to 99.6 ns after the voter-event cell accepted the transfer (800). Checks: probes
on the five cells' ports (``u_cdc_acc``, ``u_cdc_rdata``, ``u_cdc_hb``, ``u_cdc_evt``,
``u_cdc_verr``: ``src_valid_i``, ``src_ready_o``, ``src_data_i`` at a source edge,
``dst_valid_o``, ``dst_ready_i``, ``dst_data_o`` at a destination edge) find every word a
destination takes equal to the last word its source accepted and not yet taken, each at most
once, and none taken after both sides were in reset together; no source offers a word while its
side is in reset; the two crossing resets overlap and the ``clk_core`` side is released after
the ``clk_aon`` side. At the WDT block port: no response without an accepted request; after a
core reset no response for the outstanding access; an access outstanding at ``rst_aon_ni`` gets
one response, its normal one (read data the register's value) only before ``xrst_core_n`` falls,
otherwise error with rdata 0 in the two cycles after it falls. After the reset the unit
recovers: the first access is accepted within 400 cycles and every response comes within 100
cycles; the first read (in the access phases of STAGE2, from which a stale STAGE1 word differs in
every byte) and the reads after it (STAGE1 in the read phase under ``rst_core_ni``, all seven
registers otherwise) equal the chapter: kept through ``rst_core_ni`` (STATUS and RESET_CAUSE
with the expiries, COUNT 1 after a stage-2 request), reset values after ``rst_aon_ni``; FLAGS the
harts whose heartbeat word the always-on side took after ``rst_core_ni``, after ``rst_aon_ni``
those whose heartbeat was still in flight when the ``clk_core`` side entered reset, sent again.
Every ``err_o`` event and every ``voter_err_o`` event belongs to a bit or transfer the
``clk_core`` side took, once, with the chapter's fields, and every taken one leaves unless
``rst_core_ni`` falls first; ``reset_req_o`` low after every case.

Formal proofs
-------------

``make formal`` (``dv/formal``, chapter ``doc/formal.rst``): SymbiYosys proofs by k-induction
(smtbmc) and by pdr of the priority, round-robin and anti-starvation arbiters, the FIFO, the TCM
port merge and the AXI manager's table of timed-out IDs, at two or three parameter sets each
(36 proofs), and of the AXI manager (``idscp_axim_top``, both configurations, k-induction
alone: ``dv/formal/axim_starve``) that its top-level arbiter never sets a starved flag in the
complex, which makes the cover point ``CoverStarvedGrant`` of that instance unreachable (2
proofs; ``make formal FORMAL_JOBS="axim_starve.sm_ind axim_starve.bu_ind"``: both pass, 22 s and
19 s; no simulation bench). Each property of the 36 proofs is also a concurrent assertion in a Verilator bench with random
stimulus (``dv/unit/formal_<block>``, run by ``make test``). The table of timed-out IDs has the
retire command and the occupancy output: CountOut, FullMatches, RetireEmpties and RetirePush
(``dv/formal/axim_xtab``) are proved at 1, 3 and 8 entries (``make formal
FORMAL_JOBS="axim_xtab.e1_ind axim_xtab.e1_pdr axim_xtab.e3_ind axim_xtab.e8_ind"``: 4 proved);
the first release's table does not elaborate with the wrapper (no retire input), and a copy of
the RTL whose retire keeps entry 0 fails CountOut and RetireEmpties in the base case.

Top-level tests of the error path, the context queue, the watchdog and the interrupt controller
-----------------------------------------------------------------------------------------------

Control-core firmware and compute programs in ``dv/tests/cases`` use the register header and
driver of ``sw/``. The shared classes of ``dv/unit/top_sys`` apply interrupts, unit access
faults and restarts to the reference model.

* ``top_emu``: the firmware arms each injection register it can reach (ITCM, DTCM bank 0 and 1
  through stores, a compute hart's register file through code run on it, the caches through a
  compute program's refill and store update; the recovery unit's logs and checkpoint files are
  ``top_rcv_ecc``'s), provokes the read (the register-file parity error on
  harts started with checkpointing disabled: the firmware checks RCV_ENABLE at its reset value,
  clears it before the harts' first start and sets it again before their restart, and checks
  RCV_STATUS inactive at the stop and active after the restart), and its handler (mip bit 16) reads
  each record, checks source, severity, address, syndrome and hart, and clears it; the bench checks
  ``err_uncorrected_o`` and ``err_fatal_o``. The customer's latency is measured from hierarchical
  signals (the RAM read of the bad word, the record valid, the control core's mip): 4 cycles to the
  record and 5 to mip[16] for the ITCM and each DTCM bank (target 6). The scrubber finds, corrects
  and counts injected single-bit errors; scrubber write-backs colliding with control-core stores
  leave the stores' values.
* ``top_ctq`` (server-main, bringup-min): the 32-word context broadcast to every compute hart
  (four; two in bring-up, where the programs ``cc_ctq_2`` and ``ctq_cmp_2`` keep the trap
  vector, the driver's restore routine and the resume code in the 4 KB ITCM and the rest in
  external memory), with the driver's routines as shipped: the firmware's broadcast is
  ``idscp_ctq_broadcast`` (STATUS, CONFIG, 32 pushes in rounds that read STATUS), each hart
  waits in ``idscp_ctq_restore`` (WFI until its hand-over interrupt is pending, no trap), pops
  32 words from its fast page and returns to the restart PC, where it checks every register.
  Measured from the cycle the queue accepts the configuration write to the cycle the last hart
  fetches its restart PC; the figure is the worst of sixteen runs in server-main, the broadcast
  routine in the firmware and the restore routine in the compute program each at 0, 2, 4 and 6
  bytes from an 8-byte boundary (images ``cc_ctq_p<o>`` and ``ctq_cmp_p<o>`` of
  ``programs.mk``: linker scripts ``link_cc_ctq.ld`` and ``link_cmp_ctq.ld`` place the routine's
  section with ``CTQ_PLACE``, nothing else moves; built with ``CTQ_BROADCAST_ONLY``, they end
  after the broadcast), each run printed, the worst checked against 200 cycles (the customer's
  target is for four harts; bring-up runs once and prints its figure only). The first
  server-main run and the bring-up run also abort a second broadcast after one hart has consumed
  the pushed part of the context (16 words, the 4 entries of the bring-up queue) and restart each
  hart from a context (hand-over interrupt taken). ``+ctq_trace`` prints a cycle trace of each
  run's broadcast (both cores' fetch, decode and issue, the queue's pushes, STATUS reads and
  pops). Result (``make test TESTS=top_ctq``, seed 1): server-main worst 188 cycles (178 to
  188), bring-up 283 cycles (353 with the control core's second pipeline design: each refill
  round's first STATUS read comes one cycle before the queue is empty and the round polls twice;
  control-core chapter, Performance); the same test on the front end before its residue
  register and redirect stop measured a worst of 221 cycles and failed.
* ``top_fp_wait`` (server-main, bringup-min; programs ``cc_fp_wait``, ``fp_wait_cmp`` and their
  ``_2`` builds, constants of ``fp_test.h``): hart 1 pops the E pushed words and waits in a pop
  on its empty view for thousands of cycles while harts 2..N run 240 iterations of a fast-page
  CTQ_STATUS read (checked), a heartbeat write and every few iterations a pop, monitored by the
  watchdog with a stage-1 limit of 100 clk_aon cycles; no time-out may be recorded. The bench
  probes the queue's fast-page port: every request that is not a pop accepted in the cycle it is
  presented and answered in the next cycle (the CTQ chapter's figures), hart 1's pop waiting at
  least 2,000 cycles, at least 240 requests of each other hart accepted while it waits.
* ``top_ctq_deadlock`` (server-main, bringup-min; ``cc_ctq_deadlock``, ``ctq_deadlock_cmp``):
  the broadcast deadlock scenario of the first CTQ chapter (a 3E + 3-word broadcast; hart 1
  ahead, waiting in pops on its empty view; the lagging harts read CTQ_STATUS on the fast-page
  bus before each pop while the queue is full; the firmware pushes when STATUS.level has room)
  completes with every word in order at every hart and no overflow; the same fast-page probe
  checks as ``top_fp_wait``.
* ``top_ctq_full`` (server-main, bringup-min; ``cc_ctq_full``, ``cc_ctq_full_2``): compute harts
  stopped, queue full: two pushes answered with an error (INTC BUSERR bit 0 set), STATUS
  overflow, level and words to push as the chapter says, CMD bit 2; then a watchdog kick, an EMU
  read and an abort. The bench probes the control core's fabric ports: every CTQ access and the
  EMU read within the fabric's latency for a block answering in the next cycle (t + 4), the kick
  within that latency plus the watchdog's crossing (22 cycles since the majority of three
  samples behind every synchronizer; 17 before). Result (``make test TESTS=top_ctq_full``) of the
  revision before the watchdog's triplication: both configurations pass; refused push, abort and
  EMU read 4 cycles, kick 15 cycles (server-main) and 18 cycles (bring-up). With the triplicated
  watchdog: both pass, kick 22 cycles (server-main) and 21 (bring-up).
* ``top_dbg_claim`` (server-main, bringup-min; ``cc_dbg_claim``, ``dbg_claim_cmp``): source 5
  pending at hart 1 (meip polled, interrupts disabled); the APB debug agent reads T_CLAIM[1]
  twice through the debug module's system bus (both return valid and source 5) and PENDING
  after each (still pending); hart 1's own claim then returns source 5 and its complete ends it.
  The interrupt-controller model (``dv/ref/idscp_ref_intc.sv``) answers a DBG read of T_CLAIM
  like a claim and commits nothing. Result (``make test TESTS=top_dbg_claim``): both
  configurations pass.

* ``top_wdt`` (server-main, bringup-min; bring-up programs ``cc_wdt_2``, ``wdt_cmp_2`` with
  hart 1 in external memory): a compute hart stops writing its heartbeat; the stage-1 interrupt
  reaches the control core, which restarts the hart from a known-good context; the hart
  completes its work; then the control core stops kicking and ``wdt_reset_req_o`` rises. Kicks
  and time-outs on the same always-on edge (eight cases in each configuration at seed 1).
* ``top_intc`` (server-main, bringup-min; bring-up programs ``cc_intc_2``, ``intc_cmp_2``: 16
  sources, targets 0..2, edge sources every fourth so that each target owns some): the interrupt
  agent drives sources (edge pulses of 8 ns, above the chapter's minimum pulse width of three
  periods), every hart (control core and compute) claims and completes its enabled sources;
  timer and software interrupts on every hart; the WFI wake latency is printed per hart.
* ``top_buserr`` (server-main, bringup-min; firmware ``buserr_cc_<n>``, compute program
  ``buserr_cmp_<n>`` on every compute hart from external memory): six posted register-bus stores
  of the control core that the fabric or the block answers with an error (CTQ PUSH without a
  transfer, SCRUB_COUNT, an EMU hole, an unassigned window of each segment, a byte store): each
  retires without a trap, sets INTC BUSERR bit 0 and mip bit 18 (polled with interrupts off,
  after a FENCE), then raises one CcLocalBusErr interrupt per store with interrupts on; the
  context queue stays idle and SCRUB_COUNT 0. Each compute hart in turn stores a word to
  cacheable segment 8 (the AXI memory answers the write with SLVERR) and one to device segment 9
  (DECERR): no trap, one store bus-error interrupt (mip bit 17) per store with the hart's BUSERR
  bit, cleared by the hart's W1C; the firmware checks the AXI manager's EMU record (source AXI,
  uncorrected, hart, address, syndrome cause, write and source SB) and that its own interrupt
  count and BUSERR bit 0 do not change; the bench checks the interrupts and traps per hart, two
  error write responses per hart and the external words unchanged. Result (``make test
  TESTS=top_buserr``, seed 1): both configurations pass.
* ``top_emu_thresh`` (server-main, bringup-min; firmware ``emu_thresh_cc`` on the control core
  alone): corrected ITCM events (check-bit flips through the ITCM injection register) count in
  record bank 0 with only the threshold interrupt enabled in B_CTRL. With B_CE_THRESH = 4, three
  events raise no flag and no interrupt, the fourth raises mip bit 16; the handler (driver calls)
  clears the count, or raises the threshold above the count (the next event interrupts again),
  or turns the enable off; threshold 0 raises nothing, whatever the count (a written 0xFFFF
  included); from a written 0xFFFD with threshold 0xFFFF the interrupt comes at 0xFFFF, a further
  event leaves the count at 0xFFFF with the flag set, and enabling the interrupt again raises it
  at once. The firmware checks counts, SUMMARY and the count each handler entry read and reports
  them; the bench logs the RAM reads, the events, the register writes, the count and the flag,
  ``irq_o`` and mip[16] from hierarchical signals and checks them against the latency table of
  the chapter: event 2 cycles after the RAM read, count in e + 3, flag and ``irq_o`` in e + 4,
  mip one cycle after ``irq_o``, a count write visible in w + 1, the flag after a count or
  threshold write in w + 2, ``irq_o`` after a B_CTRL write in w + 1 (printed, "EMU threshold
  latency"). Result (``make test TESTS=top_emu_thresh``, seed 1): both configurations pass, every
  measured latency equal to the chapter's figure.
* ``top_emu_seq`` (server-main; firmware ``emu_seq_cc`` on the control core alone): loss-free
  clear. The firmware provokes a corrected DTCM event and reads the record with the driver
  (``idscp_emu_read``, sequence number n0); the bench then reads, through the AXI subordinate, a
  DTCM word the firmware stored with two check bits flipped, so that an uncorrected event lands
  in the record between the read and the clear. The driver's clear of the record read
  (``idscp_emu_clear_rec``, number n0) is stale: the record stays valid (uncorrected, overflow,
  the uncorrectable word's address, a new number) and EMU_STALE_CLEARS is one more; the
  driver's read-and-clear (``idscp_emu_take``) returns that record and empties it, counting
  nothing. Result (``make test TESTS=top_emu_seq``, seed 1): passes (numbers 1, 2, 3; stale
  clears 0, 1, 1); on the first release's RTL it fails (the read of EMU_STALE_CLEARS is
  answered with an error); with the driver's former ``idscp_emu_clear`` (a clear with the
  number it read itself) in the clear step it fails check 7 (the record is emptied).
* ``top_wdt_reboot`` (server-main, bringup-min; firmware ``wdt_reboot_cc`` on the control core
  alone, harts 1 and 2 monitored in both configurations): a
  watchdog reset. The firmware configures and locks the watchdog (harts 1 and 2 monitored,
  never started) and stops kicking; at the stage-2 expiry the SoC reset model of
  ``idscp_tb_sys_if`` answers ``wdt_reset_req_o`` with ``rst_core_ni`` alone (never
  ``rst_aon_ni``) after a random delay; the bench boots the complex again (images, BOOT_CTRL).
  After the reboot the firmware checks RESET_CAUSE (stage 2, missed harts 1 and 2, count 1),
  the configuration, lock and STATUS kept, clears RESET_CAUSE and STATUS. The bench checks one
  watchdog reset, no ``rst_aon_ni``, the request falling 3 to 4 clk_aon cycles (2 to 3 before the
  watchdog's triplication) after
  ``rst_core_ni`` fell and low at the end (printed, "wdt_reset_req_o fall after rst_core_ni
  fall"). Result (``make test TESTS=top_wdt_reboot``, seed 1) of the revision before the
  watchdog's triplication: both configurations pass; server-main: RESET_CAUSE 0x80010006, the
  request fell 23.2 ns after ``rst_core_ni``; on the first release's RTL it fails (the
  RESET_CAUSE read is answered with an error). With the triplicated watchdog both configurations
  pass; the request fell 32.4 ns (server-main) and 33.7 ns after ``rst_core_ni``.
* ``top_axi_xtab`` (server-main: firmware ``xtab_cc``, compute program ``xtab_cmp`` on harts
  1..4 from the ITCM; bringup-min: ``xtab_cc_2``, ``xtab_cmp_2`` on harts 1 and 2 from external
  memory): the AXI memory agent's silent ranges accept reads and never answer. Each hart times
  out twice per silent round (a D-cache refill and an uncached load, both faults stepped over by
  its handler; server-main one round, bring-up two, the second after a restart of both harts, so
  in a new epoch with new IDs; after the first bring-up round XTAB reads 4 entries, not full):
  eight IDs fill the timed-out ID table (XTAB 8 entries, full). The AXI manager's record is read
  from its source's bank (server-main bank 6, bring-up bank 1). The control core's own silent load is
  the ninth time-out: the fatal EMU record of the AXI bank with its ID (cause 5) and address,
  XTAB one held slot, ``err_fatal_o`` rises once. The restarted harts (new epoch, new IDs) do
  their work in the cacheable segment; after the bench has dropped the silent transactions (the
  SoC reset of the path) the retire command empties the table and a load with the retired ID is
  served. Result (``make test TESTS=top_axi_xtab``, seed 1): both configurations pass, nine
  silent transactions each (bring-up from this revision on); on the first release's RTL it fails
  (the XTAB read is answered with an error).
* ``top_inject_reach`` (server-main; firmware ``inject_reach_cc``, compute program ``emu_cmp``
  from its normal entry): the 7-bit injection index reaches the I-cache data parity bits 64 and
  65 (a code line refilled with the parity bit flipped, run twice): the injection register
  clears itself, the I-cache bank holds one corrected record of hart 1 with the line's address
  and syndrome bit 1 (bit 64) or bit 2 (bit 65). Result (``make test TESTS=top_inject_reach``,
  seed 1): passes (syndromes 0x2 and 0x4). On the first release's RTL it fails its check 26
  (bit 65 flips data bit 1: syndrome 0x2). The register-file injection's done pulse (from a flop,
  in the cycle after the flipped write) is exercised by ``top_emu`` (record, armed cleared); its
  cycle is compared exactly by ``cmp_directed`` (``parity_loop``).
* ``top_cc_ecc`` (server-main; firmware ``cc_ecc`` with the probes ``cc_ecc_probes.S``, control
  core alone, constants of ``cc_ecc_test.h``): single- and double-bit TCM errors under the
  control core, twelve cases: the DTCM (bank 0) and the ITCM, one and two flipped codeword bits
  (EMU injection register armed by the firmware, taken by the store of the word), and the
  instruction that uses the affected value right behind it, behind one and behind two other
  instructions. DTCM: a load of the word, a dependent add and stores of both values. ITCM: a
  code snippet whose first word (``addi a0, x0, imm``, the flipped bits in the immediate) is
  the affected one, called after FENCE.I. One bit: the right value (model comparison of every
  retire record), no trap, one corrected record in the bank (severity, source, hart 0, address,
  no overflow) and B_CE_COUNT one higher. Two bits: load access fault (cause 5, mtval the word,
  mepc the load) or instruction access fault (cause 1, mtval and mepc the snippet), the load's
  register and the sink keep their earlier values, one uncorrected record, B_CE_COUNT
  unchanged; the bench applies the instruction access faults to the model (as the base test
  does for load faults) and fails on any control-core record whose register or store value is
  the uncorrected word or twice it. Result (``make test TESTS=top_cc_ecc``, seed 1): passes, six
  traps (three of each cause), no record with an uncorrected value. bringup-min is not run (its
  EMU maps both TCMs to bank 0; the firmware's bank numbers are server-main's).
* ``top_intc_thresh`` (server-main, bringup-min; firmware ``intc_thresh_cc``, compute program
  ``intc_thresh_cmp`` on hart 1 from external memory): four edge sources of priorities 2, 4, 6
  and 4 for target 1; the hart asks the bench for edges and uses the driver calls. Sources at or
  below T_THRESHOLD stay pending with meip low and claims returning 0; a source above it is
  delivered; lowering the threshold delivers the pending sources one level at a time; raising it
  masks a pending source (meip falls, claim 0, still pending) until it is lowered again; four
  sources together are claimed in the handler in priority order (the lowest index on a tie) and
  the one below the threshold waits for the threshold to drop. The bench checks the sequence of
  valid claims, that no meip rises in the masked step, every claim response 3 cycles after the
  claim, and the latencies of the chapter: input to meip 6 cycles, T_THRESHOLD write to meip 3
  (rise and fall), a claim that leaves no candidate to meip falling 5 (printed, "INTC threshold
  latency"). Result (``make test TESTS=top_intc_thresh``, seed 1): both configurations pass, every
  measured latency equal to the chapter's figure.
* ``top_dbg``: the debug module through the APB agent on every hart: halt and resume while
  running, single step (one instruction per step, against the model), abstract read and write of
  every GPR and a set of CSRs, system bus accesses to the TCMs, register blocks and external
  memory with auto-increment, sizes and error cases, each trigger type with both actions, halt on
  restart, unassigned addresses.
* ``top_dbg_muldiv`` (server-main, bringup-min; firmware ``dbg_muldiv_cc``, constants of
  ``dbg_muldiv_test.h``): the control core halted through the APB agent 20 cycles after every
  resume while its firmware runs the eight M operations on LFSR operands (division by zero and
  the signed overflow among them); at each halt cause 3, dpc against the reference model's next
  PC and no retire record while halted; the firmware must finish, its checksum and iteration
  count equal to the values the test computes, every retire record equal to the model's, and at
  least one halt right after a multiply or divide. The test fails on a core whose halt abandons
  a multiply/divide in flight (the firmware never finishes).
* ``top_dbg_gap`` (server-main, bringup-min; the programs ``dbg_cc`` and ``dbg_cmp`` of ``top_dbg``
  and its debugger tasks): the 20-cycle halt gap of ``top_dbg_muldiv`` on programs without
  multiplies or divides (a work loop of shifts, XORs, adds and branches, an LFSR, then the service
  loop with an ECALL trap every 16 iterations, a store and a poll) on every hart, the control core
  and each compute hart in turn while the others run, from the start (the work loops) and again
  after every hart's work (the service loops): 50 halts per hart in each phase, each requested 20
  cycles after the previous resume. At every halt cause 3, dpc equal to the reference model's next
  PC, no retire record while halted, and at least one record since the previous halt (debug chapter:
  a debugger that halts soon after every resume still sees the program advance); then every hart
  finishes with the expected work result and verdict, every record compared with the model. Counted
  per hart: halts after a trap, a load, a store. Result: both configurations pass (``make test
  TESTS=top_dbg_gap``, seed 1): 100 halts per hart (50 in the work loops, 50 in the service loops),
  each after at least one new record; halts whose last record was a trap / a load / a store:
  server-main control core 1 / 2 / 13, compute harts 0 or 1 / 12 to 14 / 3 to 6; bring-up control
  core 1 / 1 / 14, compute harts 2 and 1 / 12 and 13 / 4 each.
* ``top_dbg_md`` (server-main, bringup-min; programs ``dbg_md_cc`` and ``dbg_md_cmp``, the programs
  of ``top_dbg`` built with ``DBG_MULDIV``: a ``mul`` and a ``div`` of the LFSR by the count at the
  start of the service loop, named in the program table): debug halts at a multiply or divide with
  an interrupt pending, on every hart (control core: MUL and DIV; compute harts: DIV, the unit a
  compute halt waits for; the compute multiplier is pipelined). Per hart, operation and delay D = 0,
  2, ... 26 cycles, one trial: an execute trigger with action halt at the operation (cause 2, dpc =
  its PC = the model's next PC, no record of it); then the trigger cleared, the software interrupt
  enabled (mie.MSIE, mstatus.MIE) and the resume; D cycles later MSIP is written through the system
  bus (address and size set before the resume, so one APB write starts it) and the halt request
  written. Probes (``idscp_top_dbg_md_probes.svh``) give the cycles of the halt request and of the
  pending interrupt at the core, the unit's busy interval before the operation's record and the
  record's cycle; a trial is of the pattern when the halt request reached the core while the unit
  worked on the operation and the interrupt became pending before it finished (compute: after the
  divide's W cycle, so that it committed). Every halt: cause 3, dpc = the model's next PC, no record
  while halted. Pattern trials (control-core chapter, debug: a started multiply/divide is never
  abandoned, the core halts after it, and no interrupt is taken while a halt request is present;
  pipeline chapter, debug: the hart stops issuing, waits for a committed divide, then halts): the
  operation's record is the last before the halt, dpc = its PC + 4, no trap record since the resume;
  after the next resume the interrupt is taken at once (control core: on the instruction after the
  DIV that follows the MUL, as it takes none on a multiply/divide in writeback) and the trap
  handler's EBREAK halts with mcause = MSI. The interrupt record is compared with the model, whose
  software-interrupt line a filter sets when the design's record arrives (the design decides where
  it is taken). At least one pattern trial per hart and operation is required; then every hart
  finishes its program. Result (``make test TESTS=top_dbg_md``, seed 1): passes in both
  configurations: 14 execute-trigger halts per hart and operation, pattern trials control core
  MUL 4 and DIV 13, compute harts DIV 6, 7, 6, 7 (server-main harts 1..4) and 6, 7 (bring-up
  harts 1, 2). It failed first on check ``halt_cause`` in the control core's DIV trial at delay
  0, where the halt request reaches the core right after the resume, before the DIV starts: the
  core halted before the DIV (dpc = the DIV, no record) but reported cause 2 (trigger), not 3;
  a halt with writeback empty now reports the halt request.
* ``top_fw_kill`` (server-main, bringup-min; programs ``dbg_cc`` and ``dbg_cmp``, the debugger
  tasks of ``top_dbg``): compute firewall stores killed at W, on every compute hart. The debugger
  writes x20, the address register of the service loop's heartbeat store, with a word of the ITCM
  (0xF00) and with a word of the private DTCM window (its reset value, the top eighth of the DTCM;
  the model gets the window as a store error range), and kills that store at W: by a debug entry (a
  store trigger with action halt: cause 2, dpc = the store, no trap of it, no firewall event; the
  pipeline chapter's ``lsu_commit`` rule and the D-cache chapter answer a debug entry with commit 0,
  while its W-stage list puts the store's exception first, README known issues), by an interrupt
  (MSIP pending and enabled while halted at the store, then a resume: the interrupt is taken at the
  store, mepc = the store, no firewall event; the debugger clears MSIP and lets the handler return,
  and the store takes its store access fault, cause 7, mtval = the target, with exactly one firewall
  event with the hart and the address) and by a register-file parity stop (the control core, halted
  and sent by the debugger to a store of its own, writes the hart's register-file injection register
  with parity bit 32; the debugger's next write of x20 takes the flip, and at the resume the hart
  stops before the store commits: not halted, no record, no trap, no firewall event, one
  register-file event ``ERR_SRC_CMP_RF`` uncorrected with the hart, addr = the store's PC and
  syndrome 20; the control core then restarts the hart, halted on restart, and it runs its program
  again). The probes (``idscp_top_fw_kill_probes.svh``) record the compute core's firewall and
  register-file events and count the TCM subsystem's firewall events. Counted per hart (the
  figures): 2 kills by a debug entry, 2 by an interrupt, 1 by a parity stop and 2 firewall faults
  taken; at the end the firewall events equal the faults taken (hart and address each), no TCM
  firewall event, every hart's result and verdict right, every record compared with the model. A
  store trigger with action exception on a firewall store and the kills of an AMO and of an SC to
  the firewall are tested by ``top_fw_kill_trig``, ``top_fw_kill_amo`` and ``top_fw_kill_sc``
  (section "Lookup-port turn, exclusive-access errors and restarts, atomics killed at W, trace RAM
  overload"). Result: both
  configurations pass (``make test TESTS=top_fw_kill``, seed 1): on every compute hart 2 kills by a
  debug entry, 2 by an interrupt, 1 by a parity stop and 2 firewall faults taken, so 8 firewall
  events in server-main and 4 in bring-up, each equal to its fault, and no TCM firewall event.
* ``top_cc_fence`` (server-main, bringup-min; firmware ``cc_fence``, ``cc_fence_2`` in bring-up,
  control core alone): ``FENCE`` right behind a control-core TCM store (control-core chapter,
  Data accesses and ordering). 40 probes from the ITCM, each a word or halfword store to the
  DTCM, nothing, a ``nop`` or a ``c.nop``, a ``FENCE`` and two aligned TCM loads whose base
  register is ready in decode (word, halfword and byte, signed and unsigned, at several offsets)
  of the stored word and of the next word; in bank 0, in bank 1, and with the store in one bank and the loads in the other. The
  firmware checks every loaded value against the value the assembler computed from the stored
  value and the word's pattern (verdict); every retire record is compared with the reference
  model; both loads of every probe must complete within the run's cycle budget; the design's
  assertions are on (``RspOnlyWhenWaiting`` of the writeback memory stage among them); both
  DTCM areas are read back through the AXI subordinate and compared with the model memory. A
  second run repeats the probes while the AXI subordinate reads the same areas, so that the
  control core's accesses meet the subordinate's in the DTCM arbiters. Result (``make test
  TESTS=top_cc_fence``, seed 1): both configurations pass; a core that requests a load's read
  from decode while writeback still holds the ``FENCE`` fails ``RspOnlyWhenWaiting`` at the
  first probe.
* ``top_cmp_ifault`` (server-main; firmware ``cc_boot_ifault`` with program ``ifault_cmp`` on
  hart 1, then ``cc_boot_ifault4`` with ``ifault_cmp4`` on harts 1..4 at once, from ITCM 0x2000):
  instruction access faults on the second halfword of a 32-bit instruction (RISC-V privileged
  specification, Machine Trap Value Register: mtval is the address of the portion that faulted;
  compute-pipeline chapter, Commit). Three 256-byte areas end where fetching ends: at ITCM
  0x1_0000 (past the ITCM), at external 0x8000_1000 (the bench answers that line with SLVERR) and
  at 0x9000_0000 (the device segment, which is not fetched); each ends with ``c.nop`` at E - 4
  and 0x0013, the low halfword of ``addi x0, x0, 0``, at E - 2. Each hart calls the 16 probes of
  each area twice: jumps to E - 2 or E - 4 that the branch target buffer predicts on the second
  pass (a ``c.j`` alone in its block or behind a divide whose result the next instruction needs,
  in the jump's block or the block before; a 32-bit ``jal`` that itself straddles two blocks, one
  at halfword 1; a taken ``beq``), and a straight-line run of mixed 16- and 32-bit code that
  falls through into E - 2, entered at nine points from E - 192 to E - 2, across a divide and its
  dependent add at E - 24 (the fetch buffer fills behind the stall). Each probe traps at F =
  E - 2 with cause 1, mepc = F and mtval = F + 2: every retire record (the trap record and the
  handler's CSR reads among them) is compared with the reference model and with Spike (whose
  memory ends at the same addresses), each hart's trap records are counted (96), its trap log is
  read back through the AXI subordinate and compared with these values, and the programs check
  the log after every probe. Probes of the fetch buffers (``idscp_top_cmp_ifault_probes.svh``)
  count the pops of straddling heads by the way the buffer presents them (residue register or
  the two entries; front-end chapter, Head instruction and pop), the pops of such heads whose
  second block faults (at least one per trap) and how the residue of those was loaded (at a pop,
  at the head, from a write; each reached). Result (``make test TESTS=top_cmp_ifault``, seed 1):
  passes. Every straddling head of both runs was presented through the residue register (run 0:
  940 pops, 96 with a faulting second block, their residue loaded at a pop 54 times, at the head
  6, from a write 36; run 1: 940 to 960 pops per hart, 96 faulting, 54 at a pop and 42 from a
  write); none through the two entries, which with this front end does not occur: a head block
  left by a pop with only the first half of a straddling instruction moves it to the residue at
  that edge, a block that reaches the head with only that halfword moves it there in the next
  cycle, and the room rule (two blocks buffered or in flight) keeps the next block out of the
  buffer until then. Each probe checks mtval = F + 2, so a pipeline that gives such a fault
  mtval = PC fails every probe.
* ``top_dbg_prestart`` (server-main, bringup-min; firmware ``cc_boot_tcm_g`` or ``cc_boot_ext_g``
  with ``crc_tcm`` or ``crc_ext`` on hart 1, then ``cc_boot_ext4_g`` with ``crc_ipc4`` or
  ``cc_boot_ext2_g`` with ``crc_mt_2`` on every compute hart; the ``_g`` builds of ``cc_boot.c``
  write each started hart's RESTART_PC first as the entry + 0xA40, then, after the bench's first
  gate word, as the entry, and set RUN only after the bench's go word): compute harts halted by
  the debugger before their first start (compute-pipeline chapter, Run control; debug chapter).
  With the harts held and the control core not yet released, the debugger halts each hart of the
  run (HART_STATUS halted, cause 3, HALTED bit; dpc reads 0, the reset value of RESTART_PC). Once
  the system bus reads the first restart PC written and RUN still 0, dpc reads that value; after
  the first gate word, once the system bus reads the entry in RESTART_PC, dpc reads the entry
  (dpc follows RESTART_PC before the start). In the second run a debugger write of dpc leaves it
  reading the present restart PC in both phases, hart 1 is resumed in the first phase and, in
  server-main, hart 2 in the second (each leaves the halt and retires nothing). After the go word
  the firmware sets RUN; once the system bus reads the RUN bits set, each hart still halted must
  be halted with cause 3, have retired nothing and read dpc equal to the entry, and the harts
  resumed before RUN must start at the entry, the last restart PC; after the resume (HART_CTRL =
  2, the harts from the highest down) each hart's first retire record must come after the resume
  at the entry. The programs then run to their verdicts, every record compared with the
  reference model and Spike's commit log. Result (``make test TESTS=top_dbg_prestart``, seed 1):
  both configurations pass (128 checks in server-main, 76 in bring-up); a pipeline whose halt
  before the first start leaves dpc at 0 fails (dpc 0 before and after RUN, first record at 0).

Triplication checks (make lint, make elab)
------------------------------------------

One list of the root Makefile, ``TMR_ONLY``, names the folders and files whose every flop is an
``idscp_tmr_reg`` copy or a synchronizer stage of a crossing cell: ``rtl/ctrl_core``,
``rtl/ctq``, ``rtl/emu`` and ``rtl/intc`` in this revision; each other supervision unit joins it
when its triplication lands (``rtl/wdt``, ``rtl/runctl``, and of ``rtl/regbus`` the status block
``idscp_rb_status.sv`` and the private segment ``idscp_rb_priv.sv``; the fabric's shared part
stays plain). Two checks read it:

* ``make lint-structure``: no ``always_ff``, ``always_latch`` or ``always @`` in the listed
  folders and files; a listed path that does not exist fails.
* ``make elab-tmr`` (part of ``make elab``): Yosys synthesizes and flattens each listed unit's top
  (``tmr_top.<path>`` of the Makefile: ``idscp_cc_core``, ``idscp_ctq_top``, and at their
  landing ``idscp_wdt_top``, ``idscp_rc_top``, ``idscp_emu_top``, ``idscp_intc_top``,
  ``idscp_rb_status``, ``idscp_rb_priv``) in both configurations, one Yosys run per top and
  configuration, and ``lint/tmr_check.py`` classifies every flop of the netlist: a copy of an
  ``idscp_tmr_reg`` (all three copies of each bit must survive), a synchronizer flop (the flop
  cell's source is ``idscp_sync.sv`` or ``idscp_reset_sync.sv`` and its output is the
  instance's ``meta_q`` or ``sync_q``: the instances of ``idscp_sync`` and ``idscp_reset_sync``,
  among them the two synchronizer stages of each ``idscp_cdc_handshake``), or any other flop,
  which fails. It prints the counts ("N synchronizer flops") and lists the synchronizer flops by
  instance path with their count; the handshake's own request, acknowledge and data registers
  are not synchronizer stages and must be triplicated.

Results (this revision, ``make lint elab``, both configurations; server-main figures): the
structure check passes on every entry of ``TMR_ONLY``; ``idscp_cc_core`` 10,167 flops = 3 x
3,389 bits, ``idscp_ctq_top`` 2,073 = 3 x 691, ``idscp_emu_top`` 7,650 = 3 x 2,550,
``idscp_intc_top`` 5,732 = 3 x 1,868 bits and 128 synchronizer flops (``u_gateway.u_sync``, the
64 inputs' two stages), ``idscp_wdt_top`` 1,125 = 3 x 361 bits and 42 synchronizer flops,
``idscp_rc_top`` 1,077 = 3 x 359, ``idscp_rb_status`` 180 = 3 x 60 (with the write-back
D-cache's command and scrubber registers), ``idscp_rb_priv`` 4,656 = 3 x 1,552; no other flop. Against the plain units (before their
triplication, ``make elab-tmr.idscp_wdt_top.main TMR_ONLY=rtl/wdt``): the check fails with 315
flops outside a triplicated register and lists 38 synchronizer flops (13 instances); ``make
lint-structure`` with ``rtl/wdt`` listed fails on its ``always_ff`` blocks, and with a listed
file that does not exist.

Fault-injection samples (top_seu_ctrl, top_seu_sup, top_seu_array)
--------------------------------------------------------------------

Three samples of the single-event-upset campaign run in ``make test`` (``make test TESTS=top_seu``
selects them), each one simulation on the SEU bench (``dv/seu``, ``doc/seu.rst``): the golden
run booted through the AXI subordinate, the same run booted through the back door (its lengths
must be equal, ``check backdoor``; the TCM words after the AXI load are compared with the back
door's), then one injection per sample line, booted through the back door, each followed by the
sweep of every protected array. Every failure is reported as ``check <name>: ...``.

* ``top_seu_ctrl``: five flop bits of the control core (``build/seu/sample_ctrl.txt``, seed 1,
  frames 0, 2, 4, 6, 8). Checks ``ctrl_result`` (any class but CLS_PASS) and ``ctrl_voter``
  (STATUS.VOTER 0 after the upset). It never takes a known-issue mark (``NO_MARK_TESTS``): its
  failure always fails ``make test``.
* ``top_seu_array``: ten array words (seed 1, two per EMU source: ITCM, DTCM, I-cache, D-cache,
  compute register files; TCM words from those the sweep's scrubber pass reads: every ITCM row
  and the first 4 KB of DTCM bank 0) and five directed upsets
  (``dv/tests/cases/seu_array_directed.txt``: an I-cache data and tag word, a D-cache data and
  tag word of lines the workload has used, a register of hart 2, all in frame 9, where only the
  sweep reaches them). Checks ``array_logged`` (an upset its check examined with no EMU event)
  and ``array_swept`` (an upset neither examined nor overwritten: of a valid line, a register or
  a TCM word, or of an invalid line that became valid again without the bit written). Every
  upset must end logged or overwritten; a bit of a line left invalid is overwritten by the
  line's next fill (``written=fill``). The array classes are those of ``doc/seu.rst``,
  "Classification of an array upset".
* ``top_seu_sup``: five flop bits of the supervision units whose triplication has landed
  (``build/seu/sample_sup.txt``, seed 1; the supervision units of ``TMR_ONLY``), every copy of
  their triplicated registers and their synchronizer flops being targets. Checks ``sup_result``
  (the upset changed a result, gave an EMU event other than its unit's voter event, changed the
  records the firmware read, or changed the rising edges of an interrupt line of a hart or of
  the watchdog's reset request against the golden run: ``doc/seu.rst``, What "failure" means
  per core) and ``sup_voter`` (a copy upset without a voter event of its unit). It never takes a
  known-issue mark (``NO_MARK_TESTS``). While no supervision unit has landed its sample is empty
  and it fails (``check injector``).
* All three check ``golden`` (now also: no EMU event at all in the golden run), ``backdoor`` and
  ``injector`` (a target the injector does not know).
* The upsets of the compute core, the context queue and the other units (15 flop bits in the
  former single sample) have no pass criterion and are not in ``make test``; the campaign
  (``make seu``) measures them.

Results (``make -j2 test TESTS="top_seu_ctrl top_seu_sup top_seu_array"``, seed 1, this
revision: the scrubber pass of the sweep, the fill class): all three pass. Golden run: workload
29,378 cycles, verdict at 64,412 (the sweep 35,034 cycles), back-door golden run equal, no TCM
word different from the back door's. ``top_seu_ctrl``: 5 upsets, each CLS_PASS with
STATUS.VOTER 1 (67 s of wall clock). ``top_seu_sup``: 5 upsets of copies, each CLS_PASS with its
unit's voter event, no rule broken (67 s). ``top_seu_array``: 15 upsets, 10 logged (two ITCM
rows outside the firmware's 4 KB and two DTCM words, by the scrubber pass; a register of hart 4
by the workload with a watchdog restart; every directed upset by the sweep), 5 overwritten (two
written in the run; an I-cache tag, an I-cache data word and a D-cache tag in lines invalid at
the end, ``written=fill``), none not_logged or not_read (162 s). The wall clock is that of
``make -j2`` at a load average of about 20; TEST_TIMEOUT was 600 s.

The campaign's methods (``make seu``, ``doc/seu.rst``, Cost of a campaign) are checked against
each other: ``run_seu.py --compare`` of a run folder of runs of their own, each run to its end
(``SEU_METHOD=fresh SEU_EARLY_STOP=0``, which also fails a run that matched a golden checkpoint
and then ended otherwise), and one of copied golden runs with the early stop (the default), on
the same sample; every field of every result line but the method must be equal. Results in
``doc/seu.rst``.

Supervision-unit upsets at the top level (top_sup_upset)
--------------------------------------------------------

``top_sup_upset`` (shared top-level bench, server-main; ``dv/unit/top_sup_upset``, probes in
``idscp_top_sup_upset_probes.svh``) inverts one bit of one copy of four triplicated registers
for one cycle of the unit's clock (forced 0.1 ns after a rising edge, released 0.1 ns before the
next), each at its own time: the watchdog count (``clk_aon``), an EMU record field (the record
address of bank 0), an interrupt-controller pending bit and a run-controller run bit, whose voter
sources are 12, 14, 15 and 13. Two runs, each from a reset:

* run 1, the supervised CRC32 workload of the campaign (``seu_cc``: EMU handler reading and
  clearing every record, watchdog monitoring with kicks gated by the heartbeats; ``seu_crc`` on
  harts 1..4 from cacheable external memory), the upsets 1,000, 6,000, 11,000 and 16,000
  cycles after the control core's ``RC_RUN`` write that starts the harts, while the harts run
  their CRC loops and the firmware's supervision loop polls the EMU (it starts with that write,
  some 9,700 cycles after the boot release, after the firmware's own CRC32 and the watchdog's
  configuration; the harts' loops and the supervision loop last about 19,500 cycles from it);
* run 2, the 32-word context broadcast to the four harts (``cc_ctq_p0``, ``ctq_cmp_p0``, the
  programs of ``top_ctq``'s broadcast-only run), the upsets 10, 50, 90 and 130 cycles after the
  queue accepts the CONFIG write.

Checks: ``result`` (each run's verdicts and result words, the CRC32 words against the test's own
computation, no watchdog restart or abandoned hart, the retire streams against the reference
model), ``voter`` (exactly one event on each upset unit's voter port of the EMU, by 64 cycles
after the run's last upset, with its source and the corrected severity, and no other voter
event in the run), ``record`` (run 1: the firmware read one record per upset, with exactly the
upsets' sources and no overflow, and at each upset the voters' bank held no valid record, the
handler having taken the previous one; both runs: the voter bank's B_CE_COUNT, bank 5 in
server-main, counts one per upset; run 2: the voter bank's record is valid, corrected, of the
source of the voter event that reached the EMU first, with overflow set by the later ones, and
SUMMARY shows that bank only; no event on any other EMU port), expected values from the register
chapter. The copies are named in the probes by the unit chapters' instance paths; the upset of a
unit whose triplication has not landed is compiled out (its define ``SUP_UPSET_WDT``, ``_EMU``,
``_INTC`` or ``_RC`` in the probes is not set) and fails the check ``waiting``; the four units
have landed and every check runs. With ``+sup_trace`` the probes print the voters' bank's record,
sequence number and count at each change, the EMU block's register requests and responses and
every EMU event (lines ``SUPTR``).

Run 1's timing. The firmware's EMU handler is a call of its supervision loop, which starts with
the ``RC_RUN`` write; before it the record of an event stays valid, and a second event of the
bank meets it and sets overflow (register chapter, intake rule 4). Traced with ``+sup_trace``
(seed 1): the handler read and cleared each record 247 to 353 cycles after its event (a loop
turn of 192 to 240 cycles, 170 cycles from the SUMMARY read to the clear), far inside the 5,000
cycles between upsets. An earlier revision of the test placed the upsets 4,000, 9,000, 14,000
and 19,000 cycles after the boot release: the first two, of sources 12 and 14, came before the
loop's first turn (9,665 cycles after the release), so the record of source 12 was still valid
when the EMU's event arrived; the bank set overflow and counted both, as specified, and the
firmware read three records, one with overflow. That was the test's timing, not a lost record.

Results (``make test TESTS=top_sup_upset``, seed 1, server-main): PASS. Run 1: ``RC_RUN``
write 9,665 cycles after the boot release, the four upsets 1,000, 6,000, 11,000 and 16,000
cycles after it; one voter event each (sources 12, 14, 15, 13); the firmware read four records
(sources 12 to 15, no overflow); B_CE_COUNT[5] read 4. Run 2: the upsets 10, 50, 90 and 130
cycles after the CONFIG write; B_CE_COUNT[5] read 4 and the record held source 12, the first
event's, with overflow set. The CRC32 words, the broadcast's words and every retire record
(against the reference model) were right.

Known-issue marks in make test
------------------------------

A test whose folder holds ``known_issue`` (the mark) is recorded as KNOWN, and not counted as a
failure, only when its one failure is the check the mark names (Makefile, test rule): the mark's
first line is the README's known issue, a line ``check: <name>`` names the check; the simulation
must have exited with status 1 after its final verdict line (``TEST FAILED: ...``), followed only
by the simulator's own end-of-run lines, every error line (``[<time>] ERROR <id>: ...``) must
contain ``check <name>:`` and one at least must; no simulator error, fatal or warning (an
assertion) may come before the verdict. Any other failure of a marked test is a FAIL: a build
failure, the wall-clock time-out (exit status 124), a crash, an assertion, another check, a
missing verdict line or a mark that names no check. A marked test that passes counts as passed.
Tests of ``NO_MARK_TESTS`` (``top_seu_ctrl``, ``top_seu_sup``) fail whenever they carry a mark.
``lint/coverage.py`` takes a KNOWN test as one that ended at its verdict without writing data
and refuses a KNOWN line of any other form.

Demonstration (a copy of the tree in ``build/kidemo/tree``, never the product): the copy's array
sample reduced to one injection (``array:0:1:1``, no directed upsets) and its test class given
three deliberate failures behind plusargs (``+ki_marked``: an error of check ``array_logged``;
``+ki_other``: an error of check ``array_swept``; ``+ki_assert``: a failing immediate assertion),
``dv/unit/top_seu_array/known_issue`` with ``check: array_logged``; each case one ``make test
TESTS=top_seu_array`` (or ``top_seu_ctrl``) in the copy, ``TEST_PLUSARGS`` given on the command
line:

* the marked check alone fails: ``KNOWN top_seu_array_server_main (exit status 1; known issue:
  ...)``;
* the marked check and another check fail: ``FAIL (exit status 1; not the known issue's check: 1
  error line(s) of other checks)``;
* the marked check fails and ``TEST_TIMEOUT=5`` cuts the run off: ``FAIL (exit status 124; not
  the known issue's check: a wall-clock time-out is never a known issue)``;
* the marked check fails, then an assertion stops the simulation: ``FAIL (exit status 1; not the
  known issue's check: no final verdict line)``;
* nothing fails: ``PASS``;
* a mark without a ``check:`` line: ``FAIL (exit status 1; not the known issue's check: the
  known-issue mark names no check)``;
* a mark on ``top_seu_ctrl``, which passes: ``FAIL (a known-issue mark is not allowed for this
  test)``;
* the time-out case with the Makefile of the previous revision: ``KNOWN (exit status 124; known
  issue: ...)``: the time-out passed as a known issue, as in the CI run that this change answers.

Coverage
--------

``make coverage`` (``lint/coverage.py``) reports the coverage of the runs of the last ``make
test``; it builds and runs nothing itself. Every test build (unit benches and the shared benches)
is instrumented with ``--coverage-user`` (covergroups and cover properties) and, except the
fault-injection bench, ``--coverage-line``; ``lint/coverage.vlt`` leaves ``dv/`` uninstrumented,
so the figures are of ``rtl/`` only. Each test writes ``build/unit/<test>/coverage.dat``; the
script merges them with ``verilator_coverage`` and counts a point once per source position (hit
when any instance, configuration or test hit it). The line and branch totals are over the
points of the RTL files that the run's benches compile.

* Line points are Verilator's statement blocks of procedural code (an always body, an if or
  else arm, a case item); branch points are the arms of if statements and of ``?:``. Continuous
  assignments and expressions have no point and toggle coverage is not measured.
* Cover points are the bins of the covergroups and the cover properties. A cover property is
  one bin per source position, named ``<module>.<property>`` and hit when any instance of its
  module hits it, like a line point: the control core's 31 redirect-source properties are 31
  bins whichever benches instantiate the core (``cc_redirect`` aims at them).
* Exclusions (``lint/coverage_exclusions.txt``), each with its reason, left out of both the hit
  and the total count. A line or branch exclusion names a file of ``rtl/``, the text of the line
  and the point kinds; none are listed. A bin exclusion (``bin | <covergroup> | <coverpoint or
  cross> | <bin> | <reason>``) names one bin of a covergroup by Verilator's bin name (``h[0]``
  is the first bin of the array bin ``h[]``, counted from the first value of its range;
  ``a_x_b`` the cross bin of the bins ``a`` and ``b``), or one cover property (``bin | cover
  property | <module> | <property> | <reason>``). An exclusion whose line no longer exists, whose
  covergroup, coverpoint, cross, module or cover property no source of ``rtl/`` or ``dv/``
  declares, or whose bin the data of its covergroup or module does not hold fails the report.
* Bin exclusions (47), by reason:

  - ``cg_interleave``, 39 bins: the bins of compute harts 5, 6 and 7 (``cp_prev`` and
    ``cp_hart`` ``h[4]`` to ``h[6]``, and the 33 bins of ``x_switch`` with either hart above 4).
    No shipped configuration has them: server-main has 4 compute harts, bringup-min 2.
  - ``cg_insn`` ``x_core_cls`` ``cc_x_cls[9]`` and ``cg_hart_insn`` ``x_hart_cls``
    ``h[0]_x_cls[9]`` (class amo on the control core): the control core is RV32EMC, without the
    A extension, so an AMO or LR/SC encoding is an illegal instruction, recorded in class exc.
  - ``cg_exc`` ``x_hart_cause`` ``h[1]_x_ecall_u`` to ``h[4]_x_ecall_u``: the compute core
    implements machine mode only (compute pipeline chapter), so no compute hart makes an ECALL
    from U mode.
  - ``cg_axi`` ``cp_burst`` ``fixed``: the AXI manager issues INCR (single reads and writes) and
    WRAP (refill bursts) only (AXI chapter, Transactions).
  - ``cg_axi`` ``x_resp`` ``wr_x_poison``: poison is the RUSER bit of a read beat; a write
    response has no user bit, so no write is counted as poisoned.

* ``top_cov_cc`` (server-main, bringup-min; firmware ``cov_cc``, control core alone): the
  control-core exception causes and the interrupt that no other top-level program takes. The
  firmware sets PMP entry 0 (TOR, R, W, X over the whole address space), enters U mode with MPP
  = U and MRET, stores a word to external memory and loads it back, and makes an ECALL there
  (mcause 8; the handler sets MPP = M before its MRET); in M mode with MPRV set and MPP = U it
  stores and loads a second external word and clears MPRV (both words checked by the firmware;
  the AXI scoreboard requires AxPROT[0] = 0 on these four transactions and 1 on every other
  control-core data transaction); it jumps into an address that no block decodes (instruction access fault, 1), stores to and
  loads from it (store and load access faults, 7 and 5), and starts a context transfer of word
  count 0 to hart 1 with ``mie`` bit 17 set, which makes the queue DONE and takes the done
  interrupt (mcause 0x8000_0011; the handler acknowledges done and clears the ``mie`` bit). The
  firmware checks its trap and interrupt logs (verdict); every retire record is compared with
  the reference model and the firmware's DTCM area is read back and compared with the model
  memory. A second run (firmware ``cov_starve_cc``, compute program ``cov_starve_cmp`` on hart 1
  from external memory, reference model only) sets ``TCMCFG_STARVE`` to its minimum (8) and has
  the control core post unrolled word stores to DTCM bank 0 while hart 1 loads its own words of
  that bank, so that the compute data port waits for the anti-starvation limit; both programs
  check their data and the DTCM areas are read back. At server-main both buffers are in bank 0;
  at bringup-min (4 KB DTCM, banks split at offset 0x800) the firmware's buffer is in bank 1, so
  that run does not contend there.
* The control core's external data port at the top level: in ``make test`` of this revision
  (seed 1) the AXI scoreboard paired every control-core data transaction with its retired access
  in the tests that make them (``top_rand_cc`` 1,587 at server-main and 1,985 at bringup-min,
  ``top_rand_mt`` 1,000 and 955, ``top_trace_mt`` 746, ``top_cg_rand``, ``top_rand_zb``,
  ``top_rand_mt_dcoff``, ``top_axi_xtab``; ``top_cov_cc`` 4, all four at user privilege).
  Planted faults, each in a scratch copy of the RTL (server-main): the instruction bit of the
  data requests set (``idscp_cc_lsu``, ``dmem_req_o.instr``) fails ``top_rand_cc`` and
  ``top_cov_cc`` (AxPROT[2] on every such transaction) and ``cc_directed`` (the bench's port
  check; mutation entry ``m36``); the privileged bit forced to 1 fails ``top_cov_cc`` (AxPROT[0]
  of its four user-privilege accesses).
* ``CoverStarvedGrant`` of ``idscp_starve_arb`` is one bin for all the arbiter's instances. It
  is hit in the benches of the AXI manager, the TCM and the arbiters, and in the top-level bench
  in the TCM RAM arbiters (``u_tcm.*.u_arb``, by the second run of
  ``top_cov_cc`` at server-main only). In the AXI manager's arbiter of the complex
  (``u_axim.u_top_arb``) no input sequence reaches it (proof ``axim_starve``,
  ``doc/formal.rst``, idscp_axim_top arbiter).
* Goal (the requirements' coverage goal): 90 % of the line and of the branch points (total,
  ``COVERAGE_GOAL``), and every cover-point bin that is not excluded hit. ``make coverage``
  fails on a missed goal: the total line or branch figure below 90 %, a bin neither hit nor
  excluded (listed in ``build/coverage/uncovered_bins.txt``), no cover-point bin in the data, or
  an excluded point or bin that a test hits (its reason does not hold; the report names the
  exclusion). It also fails when the report cannot be made: no test, a test without its data
  file, a data file that is empty, lacks Verilator's header or holds a line that does not parse,
  a tool error, a disagreement with ``verilator_coverage``'s own summary. The report is written
  in every case of a missed goal, and its last lines list each miss. CI (``.ci/run``) fails when
  ``make coverage`` fails. A selection (``make coverage TESTS="..."``) is held to the same goal.
* The fault-injection bench (``top_seu_ctrl``, ``top_seu_array``) records its covergroups only:
  line coverage lengthened the run of the former single sample, the longest of ``make test``, by
  about half.

Result (``make coverage TESTS="cc_redirect cc_directed common_arb"`` after ``make test`` of the
same selection, seed 1, 5 tests, all passed): lines 98.9 % (345 of 349), branches 96.3 % (316 of
328) of the files of these benches (``rtl/common`` and ``rtl/ctrl_core``); cover properties 32 of
32 (the 31 of ``idscp_cc_core`` and ``CoverStarvedGrant``); no covergroup is in this selection;
goal met. ``cc_directed`` alone reaches 30 of the 31 control-core properties (not
``CovFenceIHalf``). The whole ``make test`` was not run with this counting; CI measures it. The
last whole run (README figures) counted a cover property per instance and missed no
covergroup bin; the 130 bins it missed were instances of the 31 control-core properties outside
``cc_redirect`` and the instances of ``CoverStarvedGrant`` in the AXI manager's and a TCM
arbiter of the fault-injection bench, each property hit by another instance.

Mutation check
--------------

``make mutants`` (``dv/mutants``: ``mutants.mk``, ``run_mutants.py``) measures whether the tests
catch deliberate faults. The table ``dv/mutants/mutants.tsv`` holds 30 drawn one-line faults of
the RTL and, not drawn, one fault per triplicated supervision unit on its voter error-OR (the
line that ORs the disagreements of the unit's registers into its voter event; ``m31`` EMU,
``m32`` interrupt controller, the others as their units land), each killed by the unit bench's
upset test, and one directed fault on the control core's external data port (``m36``: the
instruction bit, AxPROT[2], of its data requests set), killed by the port check of the
control-core bench's external data responder; its header says that they are deliberate test
bugs. A fault is applied only to a copy of the
tree, never to ``rtl/`` and never as a switch of the product.

* Lines: ``python3 dv/mutants/list_candidates.py`` lists the candidate lines of ``rtl/`` per unit
  folder (assignments, conditions, case selectors and items and their continuation lines; not
  comments, headers, declarations, packages' type definitions and constants, instance
  connections, generate conditions, begin/end lines, assertions and the simulation-only
  checkers; only lines unique in their file) with a class by the names the line assigns or
  tests: control (FSM state, handshakes, valid/ready, counters, arbitration, hazards, enables)
  or datapath (the rest: ALU, address, ECC, alignment, muxes). Each class was drawn once with
  ``shuf -n 15`` across all unit folders (6,041 candidates on the revision of the draw, which
  the script still lists unchanged there); no seed is kept, the table is the record. Each line
  got one fault: an operator, a constant, a condition, an index or a signal swap that compiles
  and changes behaviour.
* Table: id, file (relative to ``rtl/``), line, class, the test and configuration that kill the
  fault (the smallest test: a unit test with its own bench where one kills it, in the smallest
  configuration that has the line), the old and new text, a comment. When a file has moved, the
  old text must occur exactly once in it, else the table is stale and the check fails
  (``make mutants-check`` runs this check alone).
* Run: the named tests first pass on the unmutated RTL (their normal ``test.<test>.<config>``
  targets, reusing their builds). Then, under ``make -j``, each entry copies ``Makefile``,
  ``rtl``, ``dv``, ``lint``, ``sw`` and ``syn`` to ``build/mutants/<id>/tree``, applies its fault
  there and runs its test with the normal rules inside the copy (``MUTANT_BUILD_JOBS`` compile
  jobs each, default 2). An entry marked ``equivalent`` runs its eqy proof
  (``dv/mutants/eqy/<id>.eqy``) against the mutated copy instead.
* Kill rule: KILLED is a test failure with a failure message (a mismatch, an assertion,
  ``$fatal`` or the testbench's cycle watchdog); a build error, a wall-clock time-out or a stale
  line is an ERROR, never a kill. The target fails unless every entry is killed, proved
  equivalent, or one of at most two waived survivors (reason in the table), and prints
  ``mutants: K killed, S survived, W waived, E errors of N`` (N entries).
* Against the first choice of test, 9 faults survived (one, in the store buffer, was then killed
  by the existing ``dc_order``); the two debug-module faults would have needed the top-level
  bench (``top_dbg``), so a unit test of the module was written instead. The weakness behind
  each survivor was closed by a new directed test, an equivalence proof or a waiver (no line
  was drawn again):

  - ``mut_cc`` (new, control core, bringup-min): ``c.addi4spn`` with every immediate bit alone
    (no existing program gives its immediate bits 2 and 3 different values); byte loads at odd and
    halfword loads at 2-mod-4 DTCM addresses are aligned loads and are requested from decode,
    so a stream of 16 costs 1.5 cycles per load like word loads (4.0 with the fault).
  - ``mut_cmp`` (new, compute core, bringup-min): mstatush reads 0 in a program and through an
    abstract access; abstract CSR and GPR writes and reads on a halted hart (cause 3, dpc,
    ``acc_done`` two cycles after the request). No compute-core unit test used the debug port.
  - ``mut_dm`` (new, debug module alone, bringup-min): reset values of SB_CTRL, SB_ADDR and
    SB_DATA; size 3 sets error 2 and sends no request, for a read and for a write; a word write
    and read of the DTCM through the TCM port. These faults need no top-level bench build.
  - Proved equivalent (eqy, sby with PDR, from the reset state): the reset value of the watchdog
    counter (held at 0 while CTRL.enable is 0, read only when enabled). The second proved entry,
    m29 (the reset value of the source field of the EMU's registered events, read only with
    their valid bit), lost its line when the EMU's registers were triplicated (the payload
    register resets as a whole); m29 was drawn again from the EMU's datapath lines with shuf:
    the position of the source field in a B_STATUS read, killed by ``emu``.
  - Two faults were first waived and are now killed by new directed tests, so no entry is
    waived: the D-cache victim mark of a fill whose valid bit is not yet written (two-way sets
    only; one extra refill, no wrong data) by ``dc_victim`` (server-main: two fills of one set
    back to back, refills counted against the victim rules of the unit chapter), and the
    I-cache hit way of a matching tag with a parity error (the lookup still misses and
    refetches; only the data bits of the syndrome of a combined tag and data parity error
    differ) by ``ic_parity`` (bringup-min: a tag parity error and a data parity error written by
    the same refill beat must report the tag error alone, the way not being a hit way).

Result (``make -j8 mutants``, seed 1, previous revision): ``mutants: 26 killed, 0 survived, 2
waived, 0 errors of 30``, two of the other entries proved equivalent; 10 min 32 s from a clone
without builds (the baseline builds of 14 tests take about 2 minutes, then 28 test runs and two
proofs) and 9 min 27 s with the baseline builds present, on 8 cores shared with other jobs. With the
two waivers retired the table names ``dc_victim`` (server-main) for m14 and ``ic_parity``
(bringup-min) for m15; those two entries were run alone after their tests passed on the unmutated
RTL (``python3 dv/mutants/run_mutants.py run m14`` and ``run m15``): both KILLED (m14: the load of
the first line after two fills 2 cycles apart answers PARKED and the line is filled twice; m15:
syndrome 0b0011 instead of 0b0001). The whole ``make mutants`` was not run again.

m14 since the fill path's line-write register: the array write moved into the register (D-cache
chapter, Fill path), whose line is granted only in hold and then passes write and show before it
takes the next line, so two fills are granted at least three cycles apart and no fill is granted
in the valid-bit cycle of an earlier one; m14 (the mark of that cycle's way) then decides no
victim, and ``dc_victim`` no longer killed it (``make mutants`` of the revision before: 27
killed, 2 equivalent, m14 survived). ``dc_victim_pace`` (server-main) grants four fills of one
set at that pace and checks their victims in the cycle after the valid-bit cycle, the closest
the register allows (its probe counts 24 grants 3 cycles after a grant of the same set, none in a
valid-bit or write cycle); the fault survives it (``python3 dv/mutants/run_mutants.py try m14
dc_victim_pace.server_main``). The entry is proved equivalent instead: ``dv/mutants/eqy/m14.eqy``
reads the harness ``idscp_dc_m14_wrap`` (the line-write register and the arrays connected as in
the D-cache, the register's load gated by its take as ``idscp_dc_mshr`` forms it, every other
control input free, line data and injection tied off, the RAMs black boxes) and leaves the
register's state, the write register's valid, fill flag and way, the valid-bit cycle's register
and the nets between them unmatched, so that they form one partition from their reset values;
sby with PDR proves all 1,636 partitions equal (``python3 dv/mutants/run_mutants.py run m14``:
EQUIVALENT; 23 minutes of wall clock on the loaded machine). As a check that the proof
depends on the register's pacing, the same proof with the load gate removed from the harness (a
load into the register in its write cycle) finds the write enables of the data RAMs not
equivalent (run in a scratch copy, not part of the table). That proof held until the arrays took
the write-back D-cache's tag word and the memory self-test's collars: on the present arrays the
same harness fails to prove the collars' clock partitions (46 minutes in the CI rehearsal of
this revision's tree), so the entry names ``dc_victim_pace`` again and is waived (``WAIVED``):
the one waived survivor of the table, equivalent by the reading above but not proved.

Gate-level checks
-----------------

``make gls`` (``dv/gls``: ``gls.mk``, bench ``tb_gls.sv``; outside CI) runs the synthesized
netlist of the bring-up configuration (``idscp_top_bringup_min``, OpenROAD-flow synthesis of
``make synth SYNTH_TOP=idscp_top_bringup_min``) in Icarus Verilog (``iverilog -g2012``) with the
flow's ASAP7 cell models (the RVT files and ``empty.v`` of the flow's
``platforms/asap7/verilog/stdcell``, read in place) and the bench's own models of the three SRAM
macros the netlist instantiates (``fakeram_256x64`` and ``fakeram7_64x25``: one port, no write
mask; ``fakeregfile_32x46``: one read and one write port; written from the macro port lists and
the behaviour that ``idscp_ram_macro_1p`` and ``idscp_ram_1r1w`` document; read data unknown
after a cycle without a read). Nothing is initialised: the cell models and the macro models hold
no initial value, so every flop and RAM word starts unknown (X); the bench checks that some
control outputs are unknown before the reset is first asserted. The simulation has no delays
(the cell models' path delays are not used; Icarus reports their state-dependent edge paths as
unsupported, the only compile message the target accepts).

One run holds both checks:

* X check: from 32 ``clk_core`` cycles after the reset release to the end of the run, each
  control output of ``idscp_top`` (``m_aw_valid_o``, ``m_w_valid_o``, ``m_b_ready_o``,
  ``m_ar_valid_o``, ``m_r_ready_o``, ``s_aw_ready_o``, ``s_w_ready_o``, ``s_b_valid_o``,
  ``s_ar_ready_o``, ``s_r_valid_o``, ``apb_pready_o``, ``apb_pslverr_o``,
  ``err_uncorrected_o``, ``err_fatal_o``, ``wdt_reset_req_o`` and the valid bits of
  ``cc_retire_o`` and ``cmp_retire_o``) is 0 or 1 at every falling ``clk_core`` edge, and
  ``wdt_reset_req_o`` also at every falling ``clk_aon`` edge. The bench also prints, per output,
  the last cycle at which it was unknown after the release.
* CRC32 run: after the TCM initialisation (status TCM[0], polled), the host loads the
  control-core firmware ``cc_boot_tcm_2`` and the compute program ``crc_tcm_2`` (code at ITCM
  offset 0xC00, data in the DTCM) through the AXI subordinate in INCR bursts, clears the mailbox
  page and writes BOOT_CTRL.release. The firmware starts compute harts 1 and 2, which each
  compute the CRC32 of "123456789" bitwise. The host polls the control core's verdict and
  tohost, then reads back the verdict (1), each hart's result word, done word and exit word, and
  tohost. The expected CRC32 is the bench's own bitwise CRC32 function, itself checked against
  the published check value 0xCBF43926. The AXI manager port is not used (a request fails the
  run), the APB port and the interrupts are idle, and no retire record may be a trap.

The netlist is of the current sources. After a synthesis, ``dv/gls/netlist.sh`` records beside
the netlist (``<netlist>.sources``) the revision whose files the synthesis read (``git describe
--always``, with ``-dirty`` when an input differs from that revision's file) and the SHA-256 of
the netlist and of every synthesis input: ``lint/tops.txt``, the top's RTL lists and every file
they name, the include files of ``rtl/common``, ``syn/config.mk`` and ``syn/idscp.sdc``. The
target synthesizes when the netlist is missing or when ``GLS_SYNTH=1`` (the flow's synthesis
results of the top are deleted first), and refuses, naming the files that differ, a netlist
without its record, a netlist replaced after its synthesis, and one whose inputs differ from the
current files; a synthesis whose inputs change while it runs fails. The run prints the netlist's
revision and ``build/gls/result`` names it.

The target fails on a missing or refused netlist, a missing cell model or program, a compile
message other than the accepted one, a wall-clock time-out (``GLS_TIMEOUT``, 3,000 s), the
bench's cycle watchdog (``GLS_MAX_CYCLES``, 8,000 cycles) and unless the run's last line is
``GLS PASSED``; it prints the cycles and the wall-clock times.

Not covered: timing (no delays, no SDF; the netlist is the synthesis result before placement
and clock-tree insertion), the AXI manager, the APB debug port, interrupts, the watchdog
beyond its reset state, and the data outputs of the ports (only their control bits are
checked for X). The macro models are the bench's, not the macro vendor's.

Result (``make gls GLS_SYNTH=1``, netlist of 298,153 cells synthesized at revision 64e99a4):
pass. Before the reset 14 of the 17 checked outputs are unknown; from cycle 32 after the reset
release none is unknown in 2,909 samples, and every checked output is known from the reset
release. The host's TCM initialisation ends at cycle 591, the image load (220 words) at 847, the
boot release is at 852; the control core's verdict (0x00000001) comes 1,853 cycles after the
boot release; both compute harts' CRC32 words are 0xCBF43926 with their done and exit words;
the control core retires 1,092 records, harts 1 and 2 675 and 623; the run ends 2,941 cycles
after the reset release. Synthesis 1,010 s, Icarus compile 26 s and run 838 s of wall-clock
time beside a layout.

Layout checks
-------------

``make pnr`` (``syn/pnr.mk``; outside CI) lays out the bring-up configuration unit by unit with
the stock OpenROAD flow on ASAP7 (``syn/config.mk``, ``syn/idscp.sdc``: synthesis, floorplan,
placement, clock tree, routing, extraction) and runs ``syn/pnr_check.tcl`` on each routed
design. A unit passes when every signal net with two or more pins is routed, the router's last
DRC count and its DRC report are both zero, and the setup and hold slack (recovery and removal
included) is not negative at the slow (WC) and the fast (BC) corner; a missing input file or an
unreadable figure fails. The parts: ``idscp_cc_core``, the compute core's three parts
``idscp_cmp_fetch`` (front end and I-cache), ``idscp_cp_top`` (pipeline and register files) and
``idscp_dc_top`` (load-store unit and D-cache), ``idscp_tcm_top``, ``idscp_tcm_port_mux``,
the periphery's seven units (``idscp_rb_fabric``, ``idscp_rc_top``, ``idscp_ctq_top``,
``idscp_wdt_top``, ``idscp_emu_top``, ``idscp_intc_top``, ``idscp_rb_status``),
``idscp_axim_top``, ``idscp_axis_top``, ``idscp_dm_top`` and ``idscp_reset_sync`` (one layout
for both instances); only the gates between the parts (the top level's four and the
periphery's ORs, 7 cells) are in no part. Each part is clocked at the insertion budget as a
balanced top-level tree would clock it (``syn/cts_latency.tcl``, integration chapter). ``make pnr-synth.<top>`` runs the synthesis step alone and times the
netlist before placement (``syn/sta.tcl``). The port budgets between the parts are generated
(``make budgets``, ``syn/gen_budgets.tcl``, ``syn/idscp_budgets.sdc``, integration chapter): the
two sides of every path between parts add up to the period.

Not covered: the wires between the parts (the budgets are from timing before placement); the
assembled complex after placement.

Results (``make budgets``, bring-up, before placement, slow corner, each part's netlist alone
with the budgets generated at revision 64e99a4): worst setup slack ``idscp_cc_core`` 157.96 ps,
``idscp_cmp_fetch`` 163.78, ``idscp_cp_top`` 155.75, ``idscp_dc_top`` 166.97, ``idscp_tcm_top``
142.06, ``idscp_tcm_port_mux`` 121.70, ``idscp_rb_fabric`` 587.85, ``idscp_rc_top`` 165.52,
``idscp_ctq_top`` 277.99, ``idscp_wdt_top`` 893.59, ``idscp_emu_top`` 196.91,
``idscp_intc_top`` 798.72, ``idscp_rb_status`` 614.53, ``idscp_axim_top`` 223.38,
``idscp_axis_top`` 129.68, ``idscp_dm_top`` 144.73, ``idscp_reset_sync`` 119.90 (the file's
header). The layouts of ``make pnr`` at this revision's bring-up RTL, part by part, are in the
README's layout table: every part is laid out and passes.
