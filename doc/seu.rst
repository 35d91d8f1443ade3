===================================
Single-event-upset injection
===================================

The single-event-upset (SEU) campaign injects single-bit upsets into the flops and protected
arrays of the complex while a CRC32 workload runs, and estimates the failure probability
P_FAIL of each core with the time-frame method of the paper "A RISC-V Fault-Tolerant
Soft-Processor Based on Full/Partial Heterogeneous Dual-Core Protection", section V.B "Time
frame span methodology". The files are in ``dv/seu`` (generator, injector, back-door loader,
bench, runner, ``seu.mk``), ``dv/unit/top_seu`` (the test class), ``dv/unit/top_seu_ctrl``,
``dv/unit/top_seu_sup`` and ``dv/unit/top_seu_array`` (the three samples run by ``make test``)
and ``dv/tests/cases``
(``seu_cc.c``, ``seu_crc.c``, ``seu_test.h``, ``seu_array_directed.txt``,
``seu_programs.mk``).

.. contents::
   :local:

Method as implemented
=====================

The paper's method: the program's execution time is split into m uniform time frames; for a
flop bit j an upset is injected in each frame; m_F(j) is the number of frames in which an upset
of bit j causes a failure (wrong result or hang); P_e(j) = m_F(j) / m; and
P_FAIL = (1 / N_FF) * sum_j P_e(j) over the N_FF flop bits of the core.

As implemented:

* m = 10. The frames split the workload of the golden run (the run without an upset) from the
  boot release to the end of the workload (the control core's store of ``SEU_SWEEP_GO``, when
  every compute hart is done); its length L in ``clk_core`` cycles is measured by the golden
  run. Frame f covers cycles [f * L/10, (f + 1) * L/10) after the boot release; the upset of a
  frame happens at a uniformly drawn cycle of the frame (seeded). The sweep that follows the
  workload (below) is not in the frames: it is the measurement's read-out, not the workload.
* One upset per bit and frame, one simulation per upset (``make seu``): every injection starts
  from a reset complex, so injections are independent.
* Every bit of the complex cannot be simulated: the campaign draws n bits per group uniformly
  over the group's flop bits (a bit of a wide register is as likely as a bit of a narrow one)
  and reports the mean of P_e over the drawn bits as the estimate of P_FAIL, with n, the number
  of injections (n * m) and a 95 % interval. The interval is the normal interval of the mean of
  P_e over the n bits (mean +/- 1.96 s / sqrt(n)); when every drawn bit has P_e = 0 it is the
  exact (Clopper-Pearson) binomial upper bound 1 - 0.025^(1/n) on the fraction of bits with any
  failure, which bounds P_FAIL because P_e <= 1.

Target list
===========

``dv/seu/gen_seu_targets.py`` derives the targets at build time from the elaborated design:
Yosys reads the RTL with ``read_slang -D SYNTHESIS`` (top ``idscp_top``, server-main), runs
``proc``, ``flatten`` and ``opt_clean -purge`` and writes a JSON netlist
(``build/seu/top.json``). Each flop cell (``$dff``, ``$adff``, ``$aldff``) is named after the
variable it drives (``$driver$<path>``, a whole variable, a struct field, an unpacked element or
a slice); each memory of the netlist is an array. Paths are mapped to SystemVerilog names below
the DUT instance of the harness (``tb_seu_tests.u_tb.u_dut``). Outputs: ``targets.tsv`` (one line
per target), ``groups.txt`` (bit counts, and the flop bits of each supervision unit),
``idscp_seu_cases.svh`` (injector cases) and the samples: in ``build/seu`` those of the tests
(``sample_ctrl.txt``, ``sample_sup.txt``, ``sample_array.txt``), in
``build/seu/campaign`` the campaign's (``sample_campaign.txt``). Nothing is committed.

Target kinds:

======== =================================================================================
kind     meaning and injection
======== =================================================================================
ff       a whole packed flop variable: forced for one cycle (see Injection)
ffsel    a struct field, an element or a slice of a flop variable: bit inverted by a
         hierarchical write
ffmem    a flop array that is not a protected array (FIFO storage, BTB, MSHR, store buffer):
         one bit of one word inverted by a hierarchical write
array    a protected array behind a RAM wrapper (TCM words, cache tags and data) or a compute
         register file: one bit of one word inverted by a hierarchical write; classified as in
         "Classification of an array upset"
======== =================================================================================

Groups and flop counts (``build/seu/groups.txt``, server-main, this revision: the EMU and the
interrupt controller triplicated, the watchdog, the run controller and the register bus not yet): flop bits count ff, ffsel and ffmem targets (each array word
bit of an ffmem counts); array bits are the protected arrays.

======== =================================== ========= ============ ============
group    hierarchy                           targets   flop bits    array bits
======== =================================== ========= ============ ============
ctrl     ``u_cc`` (every ``idscp_tmr_reg``   282       7,704        0
         copy ``copy_a_q/_b_q/_c_q``)
cmp      ``u_cmp`` (compute core, caches)    1,634     19,663       319,616
ctq      ``u_periph.u_ctq``                  129       2,073        0
sup      the supervision units:              1,047     13,650       0
         ``u_periph.u_wdt``, ``u_rc``,
         ``u_emu``, ``u_intc``, ``u_status``
         and the register bus's private
         segment ``u_periph.u_rb.u_priv``
other    TCM subsystem, AXI, debug, the      870       10,005       1,916,928
         register bus's shared part
======== =================================== ========= ============ ============

By kind: ctrl and ctq are whole variables only (282 and 129 ff targets: the copies of their
triplicated registers); cmp has 238 ff (4,353 bits), 1,353 ffsel (8,862 bits), 27 ffmem (6,448
bits) and 16 arrays (the two caches' tag and data RAMs, four register files); sup has 998 ff
(13,078 bits) and 49 ffsel (572 bits: the plain watchdog, run controller and status block);
other has 248 ff (1,056 bits), 582 ffsel (5,353 bits),
36 ffmem (3,596 bits) and 4 arrays (ITCM lanes, DTCM banks).

The supervision units by flop bits (``groups.txt``, this revision): watchdog 435, run controller
366, EMU 7,074 (2,373 before its triplication), interrupt controller 5,732 (1,987 before), status
block 43; the private segment is not yet a module of its own (0: its flops are counted in
other, as part of ``u_periph.u_rb``). The
synchronizer stages of the watchdog's crossings and of the interrupt controller's inputs
(``idscp_sync`` instances: ``u_periph.u_wdt.u_cdc_*.u_sync_req``/``u_sync_ack``,
``u_periph.u_wdt.u_sync_*``, ``u_periph.u_wdt.u_rst.*``, ``u_periph.u_intc.u_gateway.u_sync``)
are targets of the group like every other flop. As each unit is triplicated its plain registers
become the three copies of its ``idscp_tmr_reg`` instances, and the group's count grows
accordingly.

The ctrl group holds only copies of triplicated registers (no other flop in ``u_cc``), as the
structure check of the build requires.

Injection
=========

``dv/seu/idscp_seu_injector.sv`` (a module of the SEU bench ``dv/seu/tb_seu_tests.sv``, beside
the harness ``tb_top``) includes the generated cases: one case per sampled target index, the bit
and the word given at run time. A test raises the request through ``idscp_seu_ctrl`` in the
cycle of the upset; the injector acts 0.1 ns after the next rising edge of ``clk_core``:

* ff: ``force`` of the variable to its value with the bit inverted, ``release`` 2.3 ns later
  (0.1 ns before the next rising edge). The variable keeps the inverted bit after the release
  until its next load: a free-running flop loads its next state at the next edge, a flop whose
  enable is low keeps the upset, as a real upset would.
* ffsel, ffmem, array: a hierarchical write inverts the bit at the same time. Verilator 5.052
  gives an unpacked array element its pre-force value back at ``release`` (measured on a small
  design before the campaign: a forced element read its old value after the release and the
  next edge), so force is not usable there; the write has the same effect as the force of a
  whole variable.

With the upset the injector turns the DUT's assertions off (``$assertoff`` of the DUT instance)
until the start of the next run: an upset may break an invariant that an assertion states (in
the first reduced campaign of this revision an upset of a store-buffer valid bit broke its
overflow assertion, which stopped the simulation before the verdict), and the run is classified
by its results.

Both mechanisms were tried first on a small design (enable flop, free-running flop, packed
struct, enum, struct field, unpacked element, array word in generate blocks of two instances):
the upset reached only the addressed instance and bit, and persisted as described.

The bench is separate from the shared top-level bench, and the cases are generated for the
sampled targets only: a forceable variable costs simulation speed (with a force case for every
whole flop variable of the complex, 967 variables, a golden run took 23.2 s against 5.0 s with
no case, on an earlier revision). The bench of ``make test`` therefore has the cases of the
tests' samples only (5 forced variables), and the campaign builds its own copy of the bench with
the cases of its sample (``build/seu/campaign/bench``).

Workload, supervision and sweep
===============================

* Compute harts 1..4 (``seu_crc.c``, cacheable external memory, so the I-cache and D-cache are
  used): each hart fills a 32-byte buffer from a linear congruential sequence, checksums it
  twice with the bitwise CRC32 of ``crc32.h`` (a heartbeat to the watchdog every 16 bytes),
  checks "123456789" and writes AUX(h) = CRC32 of the buffer, RESULT(h) = check value and
  DONE(h).
* Control core (``seu_cc.c``, ITCM and DTCM): its own CRC32 of 64 bytes (log word), then the
  supervision loop: the EMU error handler (SUMMARY, read and clear each valid record, count
  records, sources and overflows); the watchdog kick only when every monitored hart's heartbeat
  flag is set; on a stage-1 time-out of hart h (STATUS), a restart of h from its known-good
  context (mailbox words cleared, run-controller RESTART with restart PC 0x8000_0000: the
  program and its constants in memory, registers cleared by ``crt0_cmp.S``, buffer rebuilt),
  at most two per hart; a hart that is done leaves the monitored set.
* Sweep. When every hart is done or abandoned the workload is over: the control core writes
  ``SEU_SWEEP_GO`` (the end of the frames). Every protected array is then read through its
  check:

  - each compute hart that is done loads every word of the program's cacheable image, from
    0x8000_0000 to its last data line plus 128 bytes (the next-line prefetcher fills line + 1
    or line + 3 of a loaded line): every valid D-cache line is looked up (tag parity of both
    ways) and every word of it delivered through the W-stage SECDED decode; then it reads x1 to
    x31 twice as sources of ``xor x0`` instructions (the second pass reads no value in flight,
    so every read is a parity-checked array read), and writes ``SEU_SWEPT(h)``;
  - the control core starts the I-cache check walk (IC_CTRL[2], instruction cache chapter:
    every valid line of both ways through the tag and data parity checks) and reads the TCM
    words the campaign draws from: one load per ITCM row of the first 8 KB (both lanes are
    decoded), one per word of the first 4 KB of each DTCM bank (3,072 loads; every TCM read is
    SECDED-decoded and an error logged);
  - it waits for the walk (IC_CTRL[3]) and every done hart's ``SEU_SWEPT`` word (at most 200
    polls: a hart stopped by a register-file parity error never answers), services the EMU
    once more and writes ``SEU_SWEEP_STATUS`` (bit h: hart h swept, bit 8: walk done, bit 9:
    TCM read).

  Verdict 1 (pass) when every result word is right; STATUS.VOTER is logged last. The sweep of
  the golden run takes 7,143 cycles (workload 29,321, verdict at 36,464).

  The TCM part is a read of the words the campaign draws from, not a scrubber pass: the
  scrubber walks all 40,960 TCM words (8,192 ITCM rows, 2 x 16,384 DTCM words) at one read per
  2 cycles at the least (TCM chapter, Scrubber), at least 81,920 cycles, 2.8 times the
  workload, for words that no sample draws; the loads check the same 3,072 rows and words that
  the sample can hit, in about 4,000 cycles.

Watchdog stage 1 is 3,000 ``clk_aon`` cycles (12,000 ``clk_core`` cycles); stage 2 is not used.

Boot
====

Each run starts with a reset at a fixed phase of both clocks (``rst_aon_ni`` 1.3 ns and
``rst_core_ni`` 3.1 ns after a ``clk_aon`` edge), so that every run of a simulation and of the
campaign sees the same clock relation from its reset on.

* The golden run boots through the AXI subordinate as the other top-level tests do: the TCM init
  engine (16,385 cycles at server-main) and the images in INCR bursts, then BOOT_CTRL.release
  (some 17,000 cycles from the reset release).
* The injection runs boot through the bench's back door (``dv/seu/idscp_seu_backdoor.sv``): two
  cycles after the reset release it writes every codeword of the ITCM lanes and DTCM banks (the
  images' words as the AXI load writes them, every other word zero with valid check bits, as the
  init engine leaves it) and clears the busy flag of each RAM's init engine, so the TCM reports
  init done at the next edge. The release write then starts with the host agent's AXI ID of the
  golden run. From the release on the run is that of a boot through the AXI subordinate; the
  boot costs some 30 cycles instead of 17,000.
* Both boots start the release write in the first cycle of a ``clk_aon`` period (cycle 0 modulo
  4 from the reset release), so the always-on domain sees the release at the same phase.
* Checks (``check backdoor``): after the golden run's AXI load every TCM word is compared with
  the back door's codeword (49,152 words, none may differ), and the golden run is repeated with
  the back-door boot: its workload and run lengths, class, sweep status and EMU records must be
  those of the golden run.
* ``make seu`` boots its injections the same way (``SEU_BOOT=full`` boots each through the AXI
  subordinate); see Results for the comparison of both.

Classification of a run
=======================

The bench ends a run at the control core's verdict or at the hang limit (4 golden run lengths
plus 30,000 cycles), reads the mailbox, the sweep status and STATUS.VOTER through the AXI
subordinate, and classifies:

===================== ==========================================================================
class                 meaning
===================== ==========================================================================
CLS_PASS              verdict 1, the control core's CRC, every AUX, RESULT and DONE word right,
                      no restart
CLS_RECOVERED         the same, after one or more watchdog restarts (compute failure recovered)
CLS_NOT_RECOVERED     a result wrong or a hart abandoned (compute failure not recovered)
CLS_HANG              no verdict of the control core within the hang limit
===================== ==========================================================================

Classification of an array upset
================================

The injector follows the upset bit of a protected array from its upset to the end of the run
(after the sweep). At each falling edge of ``clk_core`` it samples, for the upset word, whether
the array's check examined the bit in that cycle (and which array read the check examined), and
whether the word's protection group was written:

===================== ==============================================================================
array                 the check that examines the bit (read), the write that replaces it
===================== ==============================================================================
ITCM lane, DTCM bank  every RAM read of the word (demand read of any port, read-modify-write, the
                      sweep's loads): the word is SECDED-decoded and an error logged; a write of the
                      lane replaces it
I-cache data          a lookup whose hit way is the upset's way, of the upset's doubleword (F2: the
                      hit way's data parity); the check walk's read of the doubleword while the way
                      is valid. Lookups that do not hit that way read the word without a check and
                      do not count. A refill beat write replaces it
I-cache tag           a lookup of the set while the way is valid (the tag parity of every valid
                      way); the check walk's read of the set while the way is valid. A refill's
                      first beat replaces it
D-cache data          the W-stage SECDED decode of the word that a cacheable load takes from the
                      cache (the word of the hit way that the M stage selected), and the store
                      update's decode of the two words of its doubleword. A row write replaces the
                      upset's 39-bit word only when it writes a different codeword there: a fill
                      writes the line; a store update writes its row back with the other words as
                      read, which leaves the upset in place
D-cache tag           an M-stage lookup of the set while the way is valid (the tag parity of every
                      valid way; the next-line check's parity is not reported, so it does not
                      count). A fill replaces it
compute register file an instruction whose source read the register from the array with its parity
                      error and that the W stage takes (an instruction killed before W, or taken by
                      an interrupt in W, has no effect; it is issued again). A write of the register
                      replaces it
===================== ==============================================================================

A check counts when the array read it examined came after the upset and no later than the first
write of the word (a read in the cycle of a write returns the old word). The EMU events are
counted by source (``err_src_e``) at the EMU's event ports. The class at the end of the run, in
this order:

============== ==================================================================================
class          meaning
============== ==================================================================================
logged         the EMU received an event of the array's source after the upset
not_logged     a check examined the upset bit and no event of the source came (a failure)
overwritten    the bit's protection group was written before any check examined it
invalid_line   a cache bit never examined nor written, whose line is invalid at the end of the
               run: a lookup checks only valid ways and the check walk only valid lines, and
               the next fill of the line writes the bit before the line is made valid, so the
               bit is not state and cannot reach a result. It is "overwritten" once that fill
               comes; until the end of the run it is counted apart. Upsets of invalid D-cache
               lines are outside what loads can reach; the I-cache walk does not read them
               either (their contents are not defined)
not_read       a bit never examined nor written in a valid line or register, or a TCM word: the
               sweep did not reach it (a failure)
============== ==================================================================================

Pass rule of the arrays: no not_logged and no not_read upset; every upset is logged,
overwritten or invalid_line. With the sweep, every upset of a valid line, a register or a
swept TCM word is examined before the end of the run, so it ends as logged or overwritten.

What "failure" means per core
-----------------------------

* Control core (ctrl): any class other than CLS_PASS is a control-core result change (the
  control core's upsets must be masked by the triplication); P_FAIL must be 0. Each upset must
  also be counted by the voter: STATUS.VOTER (the ``mvoterr`` count) is non-zero at the end.
* Compute core (cmp), before recovery: any class other than CLS_PASS (a wrong result or a hang
  that the watchdog caught counts). After recovery: CLS_NOT_RECOVERED or CLS_HANG (failures the
  watchdog restart did not repair). No target value is set for either.
* Supervision units (sup): P_FAIL must be 0. An upset fails when it changes a result, loses or
  invents an EMU record or event, or drops or invents an interrupt or a time-out; a flop of a
  crossing cell is held to the same rule (an upset of one synchronizer stage must be
  harmless). The bench compares each injection run with the golden run of the same bench
  (``sup_rules`` of the test class; the result's ``sup`` field names the broken rules):

  - result: the class is CLS_PASS (every result word right, no watchdog restart, no abandoned
    hart, no hang);
  - EMU events: the injector counts every valid event at the EMU's event ports by source
    (``err_src_e``) from the boot release to the end of the run. The golden run has none (check
    ``golden``); an injection run may have events only of the upset unit's voter source (12
    watchdog, 13 run controller, 14 EMU, 15 interrupt controller, 16 status block and private
    segment), and only when the upset was of a copy of an ``idscp_tmr_reg``. A synchronizer
    upset may give none (a false disagreement would be one);
  - EMU records: the state the firmware sees, through its handler, which reads and clears every
    valid record during and at the end of the run (``seu_cc.c``; its log words): the sources of
    the records it read are exactly the voter source of the upset when that voter fired, none
    otherwise; the number of records it read is at least one and at most the number of voter
    events when the voter fired (a lost voter record, an EMU upset that drops a record, fails),
    and zero otherwise (the golden run reads none);
  - interrupts and time-outs: the injector counts the rising edges of every interrupt line of
    the control core and of each compute hart (``hart_irq_t``: external, timer, software and
    local lines; the watchdog's per-hart time-outs are local lines of the control core) and of
    the watchdog's reset request (``wdt_reset_req_o``), sampled at each falling edge of
    ``clk_core``. Each count must equal the golden run's (passed to the campaign's injections
    from ``golden.txt`` as ``+seu_golden_irq``), except the control core's EMU line, which may
    rise once more per voter record (the record interrupt, B_CTRL[0], is on from reset).

  An upset of a copy without any voter event of its unit is counted apart (``sup_voter``) and
  fails as well. What this does not observe: the cycle of an edge (a voter record changes the
  control core's timing, so the edges' cycles are not compared), records of a golden run that
  has records (this workload's has none), and the register values that the workload does not
  read.
* ctq and other: reported like the compute core (before and after recovery), no target.

Confidence
==========

See Method as implemented. The report also lists the class counts per group and, per protected
array, the counts of each array class.

How to run
==========

* ``make test TESTS=top_seu`` runs the three samples of ``make test`` (each one simulation on the
  bench ``build/bench/seu_server_main``; the golden run through the AXI subordinate and through
  the back door, then one injection per sample line, line k of n in frame k * 10 / n, booted
  through the back door):

  - ``top_seu_ctrl``: 5 flop bits of the control core (``build/seu/sample_ctrl.txt``, seed 1).
    Fails on any control-core result change (``check ctrl_result``) or voter miss (``check
    ctrl_voter``). This test never takes a known-issue mark (``NO_MARK_TESTS`` of the
    Makefile): a failure of it always fails ``make test``.
  - ``top_seu_array``: 10 array words drawn as below (seed 1) and the 5 directed upsets of
    ``dv/tests/cases/seu_array_directed.txt`` (an I-cache data and tag word, a D-cache data and
    tag word of lines the workload has used and a register of hart 2, each in frame 9, where
    only the sweep reaches them). Fails on a not_logged (``check array_logged``) or not_read
    (``check array_swept``) upset.
  - ``top_seu_sup``: 5 flop bits of the supervision units (``build/seu/sample_sup.txt``, seed
    1), drawn only from the units whose triplication has landed: the supervision units of
    ``TMR_ONLY`` in the root Makefile (the list the structure and triplication checks use;
    ``SEU_SUP_LANDED`` of ``seu.mk`` names them for the generator). While none has landed the
    sample is empty and the test fails (``check injector``: no injection). Fails on a broken
    supervision rule (``check sup_result``, What "failure" means per core) or a copy upset
    without a voter event (``check sup_voter``). Like ``top_seu_ctrl`` it never takes a
    known-issue mark (``NO_MARK_TESTS``).
  - All fail on a golden run that does not pass (``check golden``), a back door that does not
    reproduce it (``check backdoor``) and a target the injector does not know (``check
    injector``).
  - ``SEU_MORE_DIRECTED="<sample>:<file> ..."`` appends directed upsets of the same form as
    ``seu_array_directed.txt`` (path, bit, word, frame; an array word or a flop) to a sample, for
    a run by hand (for example upsets of chosen supervision flops in ``top_seu_sup``); the
    samples of ``make test`` have none.

* ``make seu``: the campaign, ``SEU_BITS`` bits per group (default 60) times ``SEU_FRAMES``
  frames (10) plus ``SEU_ARRAY_WORDS`` array words (60, one frame each), seed ``SEU_SEED`` (2),
  on ``SEU_JOBS`` processes (``nproc``), each simulation limited to ``SEU_RUN_TIMEOUT`` seconds
  (900), booted through the back door (``SEU_BOOT=full``: through the AXI subordinate).

  - Resumable: the run folder ``build/seu/campaign/run`` (``SEU_RUN_DIR``) keeps
    ``golden.txt``, ``results.tsv`` (one line per finished injection, written when it ends)
    and ``logs/``; a new ``make seu`` with the same sample continues with the injections
    without a classified result (an unclassified one runs again). The injections of all groups
    are interleaved, so a partial campaign covers every group. The full campaign (3,060
    injections: five flop groups of 600 and 60 array words; 2,460 before the supervision
    group) can so run in the background over days.
  - Each result line names the revision of its bench: ``git describe --always --dirty`` of the
    tree the campaign bench was built from, with a hash of the difference of ``rtl/`` from the
    commit when there is one (``build/seu/campaign/bench/revision.txt``). A folder of another
    revision, sample, seed or boot is refused (use another ``SEU_RUN_DIR``); the report refuses
    a results file that mixes revisions.
  - A run is classified when its log has one SEU_RESULT line that parses and a final verdict
    line with no other failure than the campaign's own checks (ctrl_result, ctrl_voter,
    sup_result, sup_voter, array_logged, array_swept); a crash, a time-out, an unparsed log, a missing verdict or any
    other failing check leaves it unclassified, which fails the campaign.
  - Report ``build/seu/report.txt`` (``SEU_REPORT``): per group n, the injections, P_FAIL and
    its 95 % interval (control core: result changes and voter misses; supervision units:
    upsets that broke a supervision rule and copy upsets without a voter event, with the count
    of each broken rule; compute core, ctq and other: before and after recovery) and the class
    counts; per protected array the counts of logged, overwritten, invalid_line, not_logged and
    not_read. Passes when every injection is classified, no control-core upset changed a result
    or went uncounted, no supervision-unit upset broke a rule or went without its voter event,
    and no array upset is not_logged or not_read. The campaign draws the sup group's bits from
    all five units, whether triplicated or not: before a unit is triplicated its upsets measure
    the plain design. ``SEU_REPORT_ONLY=1`` writes the report of a run folder without
    running; ``dv/seu/run_seu.py --compare`` compares the classes of two run folders.
  - The campaign's lock (``build/seu/campaign/lock``) is held by the runner and by the campaign
    bench's build: a second ``make seu`` while one runs stops at once.

Results
=======

This revision (the I-cache check walk, the sweep, the back-door boot, the array classes by
check; server-main, seed 1 for the samples and 2 for the campaign, ``+verilator+seed+1``; on the
shared 8-core machine):

* Golden run: workload 29,321 cycles, verdict at 36,464 (the sweep 7,143 cycles), no EMU
  record, STATUS.VOTER 0; the back-door golden run has the same lengths, and every TCM word
  after the AXI load equals the back door's (49,152 words).
* ``make test TESTS=top_seu``: both samples pass.

  - ``top_seu_ctrl``: 5 upsets of control-core flop bits (frames 0, 2, 4, 6, 8), each
    CLS_PASS with STATUS.VOTER 1 (the run 36,342 cycles: 122 fewer than the golden run).
  - ``top_seu_array``: 15 upsets: 10 logged (ITCM 2: one by the workload's fetches, one by the
    sweep's reads; DTCM 2, by the sweep; a register of hart 4 by the workload, repaired by the
    watchdog restart, CLS_RECOVERED; the 5 directed upsets, each by the sweep: the I-cache
    check walk 2, the D-cache loads 2, the register read 1), 2 overwritten (a register of hart
    1, a D-cache data word), 3 invalid_line (an I-cache tag and data word and a D-cache tag of
    sets the program does not use), none not_logged or not_read. The I-cache way 1 data word 45
    bit 3 that the previous revision's sample classed "read, not logged" (its read detection
    took every lookup of the set as a read) is invalid_line: way 1 of set 11 is never valid in
    this workload (its 30 code lines take way 0 of sets 0 to 29), so no check reads it; the
    known issue of that sample is removed. The directed register upset stops hart 2 in its
    sweep; the control core waits its 200 polls (a run of 45,036 cycles).
  - Run time, both samples side by side as ``make -j`` runs them, the machine at a load
    average of 15 to 16 (other builds and simulations on 8 cores): ``top_seu_ctrl`` 35 s (32 s
    CPU), ``top_seu_array`` 80 s (76 s CPU); at a load of 10 to 12 on another run, 45 s and
    96 s. TEST_TIMEOUT is 600 s. The sample of the previous revision (one simulation, 30
    injections, each with the 17,000-cycle boot, on a bench with the campaign's cases) ran 16
    injections in 600 s beside ``make -j8 test`` and timed out. ``make -j8 test`` itself was not
    run for this measurement (the machine is shared); the load above was higher than its eight
    jobs.

* ``top_seu_sup`` (the supervision sample), this revision (EMU and interrupt controller
  triplicated, the sample drawn from them): passes; 5 upsets of copies (an EMU bank's corrected
  counter and record syndrome, an EMU event register, an interrupt-controller input filter
  sample, the timer's upper half), each CLS_PASS with its unit's voter event, one firmware
  record and one rise of the control core's EMU line; 56 s of wall clock at a load average of
  about 10. On a merge of this branch with the branches of the
  five triplicated units (every unit in ``TMR_ONLY``; not this tree), the 5 upsets of its sample
  (copies of an EMU record address, of two EMU event registers, of an interrupt-controller owner
  register and of a watchdog response register) each CLS_PASS with a voter event of its unit,
  one record read by the firmware and one rise of the control core's EMU line (``irq=0:1``), no
  other EMU event and no other interrupt edge: the test passes (91 s of wall clock at a load
  average of about 10). The golden run has no interrupt edge at all (``irq=none``). On the tree
  before the triplication (the units plain, the sample drawn from all of them by hand), its 5
  upsets of EMU event registers and of a run-controller counter left the results and the rules
  unbroken. The groups of that merge (``groups.txt``): sup 18,809 flop bits (watchdog 1,125, run
  controller 1,065, EMU 7,122, interrupt controller 5,732, status block 123, private segment
  3,642).
* Cost of one run: the golden process (boot through the AXI subordinate, 17,000 cycles, plus
  the run, then the run booted through the back door) took 36 s of CPU time on the bench with
  a campaign's cases; an injection booted through the back door costs one run (36,464 cycles
  plus some 30 of boot) against 46,000 cycles before (boot and run).

* Back-door boot against the boot through the AXI subordinate (``make seu SEU_BITS=5
  SEU_ARRAY_WORDS=5``, revision 6c676f2): the 82 injections of the first two bits of each flop
  group (each in all 10 frames) and the first two array words, run both ways (the second with
  ``SEU_BOOT=full SEU_LIMIT=2`` in its own run folder, on the same campaign bench;
  ``dv/seu/run_seu.py --compare``): every injection has the same class (and control-core
  result change and array class) both ways, and the same workload and run lengths to the
  cycle. On the 2-job runs beside other work, an injection took 11.8 s of wall clock through
  the back door (205 injections in 20.1 minutes) and 21.3 s through the AXI subordinate (82 in
  14.5 minutes).

* Reduced campaign (``make seu SEU_BITS=5 SEU_ARRAY_WORDS=5 SEU_JOBS=2``, revision 6c676f2,
  back-door boot, m = 10): 205 injections, all classified, report ``build/seu/report.txt``:

  ======== ====== ===== ========== ============================= ============================
  group    N_FF   n     injections P_FAIL before recovery (95 %) P_FAIL after recovery (95 %)
  ======== ====== ===== ========== ============================= ============================
  ctrl     7,557  5     50         0 (0 .. 0.522), no result     voter count > 0 in 50 of 50
                                   change
  cmp      19,855 5     50         0 (0 .. 0.522)                0 (0 .. 0.522)
  ctq      2,073  5     50         0 (0 .. 0.522)                0 (0 .. 0.522)
  other    14,877 5     50         0 (0 .. 0.522)                0 (0 .. 0.522)
  ======== ====== ===== ========== ============================= ============================

  Array words (5, one per EMU source): ITCM lane 0 logged, DTCM bank 1 logged, compute register
  file of hart 1 logged, I-cache way 1 tag invalid_line, D-cache bank 0 way 1 data
  invalid_line; none not_logged or not_read: the campaign passes. The store-buffer valid bit of
  the sample (``u_cmp.u_dc.u_sb.valid_q`` bit 3) broke the buffer's overflow assertion in a
  first run of this campaign (revision 0f47dc7 of this branch), which stopped those 10
  simulations before their verdict (unclassified: the campaign failed); with the assertions off
  from the upset on they are CLS_PASS.
* Resuming: a run of the same reduced campaign on revision fc05d95 of this branch was stopped
  after 64 injections; ``make seu`` again continued with the 141 others ("205 injections, 64
  done, 141 to run"). ``make seu`` after a change of the tree (revision 6c676f2-dirty) refuses
  the run folder of 6c676f2.
* The full campaign (``make seu``, 2,460 injections before the supervision group, 3,060 with it)
  was not run on this tree: at 11.8 s of wall clock per injection per job (measured above, the
  machine shared) it takes about 8 CPU-hours (10 with the supervision group).

Known limitations
=================

* Sampling: P_FAIL is estimated over the drawn bits, not over all N_FF bits.
* TCM words are drawn from the first 4 KB of each lane or bank, the words the sweep reads (they
  hold the workload's code, data, stacks and mailbox page); the rest of the TCMs is neither
  drawn nor swept.
* The classification's checks are named by the hierarchical signals of the units (the cache
  lookups' hit and valid terms, the D-cache W stage and store update, the compute pipeline's W
  stage, the RAM wrappers' ports): a renamed signal stops the bench build; a changed check (a new
  path that checks a word) must be added to the generator's families.
* Only server-main is targeted (the generator reads the default parameter of ``idscp_top``).
* The bench's file list ``dv/seu/tb.f`` repeats the one of the top-level bench without its test
  module; a file added to ``dv/top/tb.f`` must be added there too.
