==========================
Compute-core front end
==========================

The folder ``rtl/cmp_frontend`` holds ``idscp_fe_top``, the instruction fetch front end of the
multithreaded compute core: fetch thread select, per-hart program counters, branch target buffer
(BTB), gshare direction predictor, per-hart return stacks, per-hart fetch buffers and the RVC
aligner. It covers pipeline stages F1 and F2 and presents each hart's head instruction to issue
select in D. It takes ``parameter idscp_cfg_pkg::cfg_t Cfg`` (default ``CfgServerMain``) and
checks ``cfg_check(Cfg)`` at elaboration. Interface structs are those of ``idscp_cmp_pkg``
(``fe_insn_t``, ``fe_redirect_t``, ``fe_update_t``, ``ic_req_t``, ``ic_rsp_t``) and
``idscp_pkg`` (``tcm_req_t``, ``tcm_rsp_t``, ``seg_attr_t``, ``epoch_t``).

The fetch unit ``idscp_cmp_fetch`` (``rtl/top``) joins the front end and the I-cache
(``idscp_ic_top``) through the lookup and refill-done ports and ORs the I-cache invalidate
command of the control register with the FENCE.I request of the load-store unit;
``idscp_cmp_core`` instantiates it beside the pipeline and the load-store unit, and it is one of
the three layout parts of the compute core (integration chapter, synthesis and layout).

``N`` = ``Cfg.num_cmp_harts``. Per-hart arrays are indexed by ``h = hart_id - 1``; struct fields
carry the real hart id (1..N).

Interface
=========

============================ ===== ========================= ======================================
port                         dir   type                      function
============================ ===== ========================= ======================================
``clk_i``, ``rst_ni``        in    logic                     clock, asynchronous active-low reset
``fetch_en_i``               in    ``[N-1:0]``               hart may fetch (run control/pipeline)
``redirect_x_i``             in    ``fe_redirect_t``         mispredict resolved in X
``redirect_w_i``             in    ``fe_redirect_t``         trap, mret, FENCE.I, restart, refetch
``update_i``                 in    ``fe_update_t``           predictor training from X
``insn_valid_o``             out   ``[N-1:0]``               hart has a head instruction
``insn_o``                   out   ``fe_insn_t [N-1:0]``     head instruction of each hart
``insn_pop_i``               in    ``[N-1:0]``               one-hot0: head of that hart is taken
``ic_req_valid_o``           out   logic                     I-cache lookup (F1)
``ic_req_ready_i``           in    logic                     I-cache can take a lookup this cycle
``ic_req_o``                 out   ``ic_req_t``              hart, block address, epoch
``ic_rsp_valid_i``           in    logic                     lookup answer, one cycle after request
``ic_rsp_i``                 in    ``ic_rsp_t``              hit, 64-bit block, error
``ic_refill_done_i``         in    ``[N-1:0]``               line of the hart's miss is valid: retry
``tcm_req_valid_o``          out   logic                     ITCM fetch request
``tcm_req_ready_i``          in    logic                     ITCM request granted
``tcm_req_o``                out   ``tcm_req_t``             ITCM read of one 64-bit row
``tcm_rsp_valid_i``          in    logic                     ITCM response (``TcmRspLatency`` = 2)
``tcm_rsp_i``                in    ``tcm_rsp_t``             row data, poison, error
``seg_attr_i``               in    ``seg_attr_t [15:0]``     external segment attributes
``epoch_i``                  in    ``epoch_t [N-1:0]``       hart epochs, passed to the I-cache
``idle_o``                   out   ``[N-1:0]``               no fetch of that hart in flight
``hpm_o``                    out   ``fe_hpm_t [N-1:0]``      performance-monitor taps, from flops
                                                             (``Cfg.zihpm``; 0 without it)
============================ ===== ========================= ======================================

``hpm_o[h]`` (compute pipeline chapter, section Performance monitors, events 1, 2 and 8) is
registered: ``ic_access`` is set in the cycle after a live F2 block of hart h was answered by the
I-cache (not a fault block), ``ic_miss`` when that answer was a miss, ``fb_empty`` when
``fetch_en_i[h]`` was high and ``insn_valid_o[h]`` low.

Fetch sources and access check
------------------------------

The front end fetches aligned 64-bit blocks. The source of a block is chosen from the block
address (``decode_region`` of ``idscp_pkg``):

* ITCM window, below ``Cfg.itcm_bytes``: read through the TCM port. Request fields:
  ``master = TCM_MST_CMP``, ``hart`` = hart id, ``addr`` = block address (bits [2:0] zero),
  ``op = TCM_OP_READ``, ``be = 8'hFF``, ``wdata = 0``, ``amo = AMO_SWAP``,
  ``tag = {1'b0, h[2:0]}`` (bit 3 = 0 marks a fetch). The response is taken exactly
  ``TcmRspLatency`` cycles after the grant (the tag is not used by the front end).
* External segment ``s = addr[31:28]`` with ``seg_attr_i[s].cmp_enable`` and
  ``seg_attr_i[s].cacheable``: I-cache lookup with ``ic_req_o = {hart id, block address,
  epoch_i[h]}``.
* Anything else (ITCM window beyond the ITCM size, DTCM, register segments, fast page, hole,
  external segment not enabled for compute or not cacheable): no access; the block is delivered
  with ``fetch_error = 1`` in program order. After such a block the hart fetches nothing more
  until it is redirected.

A TCM response with ``poison`` or ``error``, and an I-cache answer with ``error``, mark every
instruction of that block with ``fetch_error``.

Fetch thread select (F1)
------------------------

Each cycle at most one hart is selected, round-robin (``idscp_rr_arb``) over the harts that are
eligible in that cycle; ineligible harts are skipped without a bubble. A hart is eligible when

* ``fetch_en_i[h]`` is high (selection may happen in any cycle in which it is high, so fetching
  resumes at the latest in the cycle after it rises);
* its fetch buffer has room: valid buffer entries plus its live in-flight blocks < 2 (the
  residue register of the aligner, below, takes no entry);
* it is not waiting for an I-cache refill, it has not stopped after a faulting block, and it
  has not had as its head instruction one after which its stream continues only by a redirect
  from W
  (ECALL, EBREAK, C.EBREAK, MRET, WFI, the other SYSTEM encodings with funct3 0, which trap as
  illegal, and FENCE.I; a predecode bit per halfword, from the halfword that starts the
  instruction, marks them): the blocks after such an instruction are never used, and a fetch of
  one would hold the ITCM request port (below) that the redirected stream needs (the stop is registered: it applies from the cycle after
  the instruction became the head, and ends with the hart's next redirect or flush);
* for an I-cache block: ``ic_req_ready_i`` is high, no ITCM fetch of that hart is in flight and
  no other hart holds the lookup port's turn; for a faulting block: no ITCM fetch of that hart is
  in flight; for an ITCM block: the TCM request holding register is empty (see below), no other
  hart holds the ITCM turn, and no hart holds the lookup port's turn while ``ic_req_ready_i`` is
  high.

Port turns: the ITCM request (its holding register) and the I-cache lookup port each have a turn and
a round-robin pointer of their own. A hart that meets every condition above except that its port is
free (the holding register is full, ``ic_req_ready_i`` is low) is waiting; in a cycle in which no
hart holds that port's turn, the first waiting hart at or after the port's pointer is given it (from
the next cycle) and the pointer moves past it. The hart keeps the turn until it is selected for that
port or stops meeting the other conditions (sleeping, stalled, its buffer full, its PC moved to
another source); meanwhile no other hart is selected for that port. A port that is free only in
single cycles between long holds (the holding register behind the control core's fixed priority at
the ITCM, the lookup port between refill writes) is therefore shared round-robin among the harts
waiting for it, whatever the position of the fetch pointer: an ITCM turn holder is the only hart
that can take the empty holding register, which stays empty until the round-robin select reaches it;
a lookup turn holder competes, in the cycles with ``ic_req_ready_i`` high, only with harts fetching
a faulting block.

TCM request handshake: the F1 request is presented combinationally on ``tcm_req_*``. If it is not
granted in that cycle it moves into a holding register and is presented from there, unchanged,
until granted (a request is never withdrawn, also not after a redirect of its hart; its response
is then discarded). While the holding register is full no new ITCM fetch is selected.

Timing (no stalls): F1 in cycle t; an I-cache block is written into the fetch buffer at the end
of t+1 and its first instruction is on ``insn_o`` in t+2. An ITCM block granted in t is written
at the end of t+2 and visible in t+3. A redirect in cycle t: the hart's ``insn_valid_o`` is low
from t+1, the new PC can be selected from t+1, and its first instruction is visible at the
earliest in t+3.

I-cache miss: an answer with ``hit = 0`` puts the hart into the refill-wait state: its younger
in-flight fetches are dropped, its PC returns to the missed block's fetch address (and its
history and return-stack pointer to their values before that block), and it is not selected
until ``ic_refill_done_i[h]`` (then it retries the lookup) or a redirect. A ``refill_done`` pulse
of a hart that is not waiting is ignored.

Head instruction and pop (D)
----------------------------

``insn_valid_o[h]`` and ``insn_o[h]`` are combinational from the fetch-buffer registers of hart
``h``. Fields:

* ``pc``: address of the instruction.
* ``insn``: a 32-bit instruction, or a compressed one in bits [15:0] with bits [31:16] zero and
  ``compressed = 1`` (bits [1:0] != 2'b11).
* ``pred_taken``, ``pred_target``: the front end fetched ``pred_target`` after this instruction.
  ``pred_target`` is 0 when ``pred_taken`` is 0; the correct fall-through is the pipeline's own
  ``pc + 2/4``.
* ``ghr``: the hart's global history before this instruction's prediction (see below), in
  ``GhrW`` bits (only the low ``log2(Cfg.gshare_entries)`` bits are used).
* ``ras_ptr``: the hart's return-stack top pointer before this instruction (low
  ``log2(Cfg.ras_entries)`` bits used, upper bits zero).
* ``fetch_error``: instruction access fault. An instruction whose first halfword comes from a
  faulting block is presented with ``insn = 0``, ``compressed = 1``; a 32-bit instruction whose
  second halfword comes from a faulting block is presented with its first halfword in [15:0]
  (bits [31:16] zero), ``compressed = 0``, ``fault_hi = 1`` and ``pc`` of the instruction.
* ``fault_hi``: the fault is on the second half of a 32-bit instruction only (0 for every other
  instruction, faulting or not).

``insn_pop_i[h]`` (at most one bit set) consumes the head of hart ``h`` in that cycle; the next
instruction of that hart, if in the buffer, is presented in the next cycle, so one hart alone can
issue every cycle. A pop is only legal while ``insn_valid_o[h]`` is high. An instruction popped
in the same cycle as a redirect of its hart is from the old path (the pipeline drops it).

Aligner: 16-bit instructions at any halfword, 32-bit instructions at any halfword including one
straddling two consecutive blocks (presented when both blocks are in the buffer). Instructions
after a predicted-taken instruction in the same block are discarded.

Residue register: when the head block is left with only its last halfword and that halfword
starts a 32-bit instruction (not faulting, the block not cut by a predicted-taken entry), the
halfword moves into a 16-bit residue register of the hart (with its block address and predecode
bit) and the block's entry is freed; a block written into an empty buffer with only that
halfword valid (a redirect or predicted target at offset 6) goes to the residue directly. While
the residue is valid, the head instruction is the residue with halfword 0 of the head block (the
next block), its ``pc`` the residue's address, its prediction fields those of the head block.
So a block of code whose 32-bit instructions straddle blocks (code at offset 2 or 6 of an 8-byte
boundary) holds its entry only for the halfwords it still delivers, and the hart can have two
blocks in the buffer or in flight ahead of the straddling instruction, as with aligned code; a
redirect, misfetch or flush of the hart empties the residue with the buffer.

Redirects
---------

A redirect (``valid`` with hart id ``h+1``) drops every buffered instruction and every in-flight
fetch of that hart (in-flight blocks are marked killed and their answers discarded), clears the
refill-wait and stopped states and sets the PC to ``redirect.pc``. If ``redirect_x_i`` and
``redirect_w_i`` name the same hart in one cycle, ``redirect_w_i`` wins. Redirects of two
different harts in one cycle are both applied. Other harts lose nothing.

Prediction
----------

All prediction is made in F1 on the fetch block, with only the next-PC multiplexer after the
lookups:

* BTB: ``Cfg.btb_entries`` entries, fully associative, tagged by hart and by the block address of
  the last halfword of the control-flow instruction (``end = pc + 2`` for a 32-bit instruction,
  ``pc`` for a compressed one). Each entry holds the halfword offset of ``end`` in its block, the
  kind (``cf_kind_e``) and the target. A fetch from block address ``b`` at halfword offset ``s``
  hits an entry with the same hart, block ``b`` and offset >= ``s``. At most one entry per hart
  and block.
* Direction: on a hit of kind ``CF_BRANCH`` the gshare counter decides (taken when counter bit 1
  is set). gshare: ``Cfg.gshare_entries`` two-bit counters shared by the harts, index =
  ``b[L-1:0] XOR ghr[L-1:0]`` with ``L = log2(Cfg.gshare_entries)``; counters reset to 2'b01.
  Every other kind predicts taken.
* Target: ``CF_RET`` takes the hart's return-stack top; every other kind the BTB target.
* On a predicted-taken hit the next fetch is the target and the block is cut after the
  instruction; otherwise the next fetch is ``b + 8``.
* History: on every BTB hit the hart's history shifts the predicted direction in:
  ``ghr = {ghr[GhrW-2:0], taken}``. Instructions of the block after a predicted-not-taken branch
  carry the shifted history.
* Return stack: ``Cfg.ras_entries`` entries per hart, circular; ``CF_CALL`` predicted in F1 pushes
  the address after the call's last halfword, ``CF_RET`` pops.
* A hart's first fetch after a misaligned prediction (a 32-bit instruction whose second half was
  cut off by a predicted-taken BTB entry) is made without prediction; the front end refetches
  from that instruction and removes the entry.

Predictor update
----------------

``update_i`` is sent by the pipeline for every resolved control-flow instruction, and for a
non-control-flow instruction that was delivered with ``pred_taken = 1`` (``kind = CF_NONE``,
``mispredict = 1``; the pipeline also redirects to ``pc + 2/4``).

* Same cycle, when ``valid && mispredict``: the hart's history becomes
  ``{update.ghr[GhrW-2:0], update.taken}`` and its return-stack pointer becomes ``update.ras_ptr``
  plus 1 for ``CF_CALL``, minus 1 for ``CF_RET``, unchanged otherwise (overriding any F1
  prediction of that hart in the same cycle).
* Two cycles later (registered): taken with ``kind != CF_NONE`` writes the BTB entry of
  (hart, end block) if present, else allocates the first invalid entry or, when all are valid,
  the entry of a round-robin replacement pointer. ``kind = CF_NONE`` with ``mispredict``
  invalidates the matching entry. ``CF_BRANCH`` trains the counter at ``end block XOR
  update.ghr`` (increment when taken, decrement otherwise, saturating). A mispredicted
  ``CF_CALL`` also rewrites the return-stack entry ``ras_ptr + 1`` with ``pc + 2/4``.

Quiesce
-------

``idle_o[h]`` is high when hart ``h`` has no block in F2, no TCM request held or in flight.
With ``fetch_en_i[h]`` low it falls no further; an I-cache refill started by the hart is not
counted (it completes into the cache independently).

Clock gating
============

With ``Cfg.clock_gating`` (server-main; off in bring-up, where no gate and no enable logic
exists) the per-hart front-end state of hart h sits behind two gates of the common cell
``idscp_clock_gate``, one in its fetch buffer (``g_hart[h].u_buf``) and one in its return stack
(``g_hart[h].u_ras``), each next to the flops it clocks (``clk_gated`` in each module), both with
the same enable. ``test_en_i`` (the top level's scan-test input) forces them open.

* Gated flops: the fetch buffer's two block entries (``entry_q``: data, halfword valid mask,
  predecode, prediction, error) and its residue register (``res_q``), and the return stack's
  entries. Their control stays on ``clk_i``: the entries' valid bits, the residue's valid bit,
  the stop flop, the return-stack pointer; so do the hart's PC, history, refill-wait, stop and
  no-prediction flops, the F2 register, the ITCM fetch pipeline, the BTB, the gshare counters
  and the update pipeline, which all harts share.
* Enable ``fe_cg_en[h]`` (``cg_en_i`` of both modules), formed in ``idscp_fe_top``: the reset
  (below), or ``fetch_en_i[h]`` (from the compute pipeline: its started, halted, sleep, error,
  walk and recovery flops and the run controller's run and quiesce flops, through an AND), or the
  F2 register holds a block of the hart (``f2_q.valid`` and its hart index, killed or not), or an
  ITCM fetch of the hart is held or in flight (``itcm_busy[h]``, flops of the ITCM fetch
  pipeline), or the update pipeline's second stage writes a return-stack entry of the hart
  (``u2_q.ras_wr`` and its hart index). A hart pops its head only while it may issue, which
  needs ``fetch_en_i[h]``; a block reaches its buffer only from F2 or the ITCM pipeline; a
  return-stack entry is written only by a push of the hart's F1 fetch (which needs
  ``fetch_en_i[h]``) or by the update pipeline. The enable is a superset of every write.
* The gate is closed while the hart sleeps (WFI), is held by its run bit or a quiesce request,
  is halted, stopped by an error, walks its registers after a restart or is restored by the
  recovery unit, once its in-flight fetches and return-stack updates have ended.
* Wake-up: ``fetch_en_i[h]`` rises in the cycle in which the hart may fetch again (the cycle
  after the run controller's run write, after the wake of a WFI, after a resume); the gate lets
  the edge at the end of that cycle through, the edge at which its F1 fetch pushes the return
  stack, one cycle before its first block is written into the buffer: zero cycles of wake-up.
  The fetch latencies (F1 in t, head in t + 2, redirect in t, new path from t + 3) are
  unchanged.
* Flushes while the gate is closed act on the valid bits only (the entries' contents are not
  written on a flush).
* Reset: the gates are open while the unit's reset is asserted (``in_reset_q``, a term of
  ``fe_cg_en[h]``: a flop of the free-running clock, set by the reset and cleared at the first
  rising edge after the release, so that the gates are open from the first edge in reset to one
  edge after the release and the reset tree is no data input of an enable), so every flop behind
  them takes its reset: the return-stack entries their asynchronous reset, at a clock edge too
  when the reset is low from power-up without a falling edge; the buffer entries and the residue
  have no reset and are read only while valid.
* Assertions: ``BufGateComplete`` (fetch buffer): with the enable low there is no write and no
  pop, the residue is not loaded, and every entry that is valid in the next cycle has its
  present contents as next state; ``RasGateComplete``: with the enable low there is no push and
  no entry write; ``RasGateOpenInReset``: the enable is high in the cycle after every cycle in reset.

Run with the gates (server-main), the assertions active: ``make test TESTS="fe_fair cmp
top_cmp_ifault top_rand_mt top_rand_cmp top_ipc top_ipc4"`` passes, and the cover properties
``CovBufGateWake`` and ``CovRasGateWake`` record gates that close and open again. The test
plan's ``top_cg_hart`` measures the closed gates and the wake-up (section Clock gating).

Microarchitecture
=================

Modules
-------

========================== ==================================================================
module                     function
========================== ==================================================================
``idscp_fe_top``           thread select, per-hart PC/history/state, next-PC multiplexer,
                           F2 register, fetch-buffer write, redirects, update pipeline
``idscp_fe_btb``           fully associative BTB in flops (CAM compare in F1), allocation
``idscp_fe_gshare``        two-bit counters in flops (512 x 2 bits at server-main)
``idscp_fe_ras``           return stack of one hart
``idscp_fe_fetch_buf``     two-block fetch buffer, residue register, RVC aligner and the stop
                           after an instruction that W redirects, of one hart
``idscp_fe_itcm_fetch``    TCM request holding register and fixed-latency response pipeline
``idscp_fe_pkg``           private types: fetch descriptor, prediction, buffer entry
========================== ==================================================================

Pipeline and timing
-------------------

* F1 path: eligibility (all inputs from flops, ``fetch_en_i``, ``ic_req_ready_i``; the port turns
  are flops, and their next state, the turn pointers' pick of the waiting harts, is computed beside
  the PC path and ends in the turn registers) -> round-robin grant -> PC multiplexer -> in parallel:
  BTB compare (hart, 29-bit block, offset), gshare index XOR and 512:1 counter multiplexer,
  return-stack top multiplexer, ``PC + 8`` incrementer -> next-PC multiplexer -> PC register. The
  only arithmetic after the compare is the 2-bit halfword increment of a call's return address (a
  multiplexer in practice); ``PC + 8`` is computed from the selected PC in parallel with the
  lookups. The same selected PC drives the I-cache RAM address and the TCM request.
* F2 path: I-cache answer (after tag compare, way select and parity in the cache) -> hit/miss
  decision -> fetch-buffer write enable and PC-replay multiplexer. Predecode (two bits per
  halfword: 32-bit or compressed, and the redirect predecode of the opcode and funct3 bits) is
  written with the block.
* D path: the aligner is combinational from the buffer registers: priority encoder of the first
  valid halfword, two 16-bit multiplexers, the straddle select, then a 2:1 multiplexer on the
  residue's valid flop. ``insn_pop_i`` only updates halfword-valid masks, the compaction
  multiplexer into the buffer registers and the residue's load. The stop flop takes the head's
  valid and redirect predecode bit; being registered, the stop adds no logic to thread select
  but one input of each hart's eligibility.
* Predictor update: stage 1 registers ``update_i``; stage 2 registers the instruction's end
  address (one incrementer), the gshare index and a call's return address (a second adder in
  parallel); stage 2 drives the BTB compare-and-write, the counter write and the return-stack
  entry write. History and return-stack pointer repair use ``update_i`` directly (a shift and a
  2-bit increment).

In-flight tracking
------------------

Fetches in flight are the F2 register and the ITCM holding register and response pipeline. Each
carries its hart index and a kill bit; a redirect or miss of a hart sets the kill bit of all its
entries in the same cycle (no sequence numbers: a killed request held for many cycles cannot
alias). Killed entries do not count as buffer room. Per hart the blocks are written in fetch
order: an I-cache or fault block is not selected while an ITCM fetch of the same hart is live.

Verification status
-------------------

Run by the designer (scratch testbench, not part of the suite): the front end with the I-cache,
a memory-port model (12-cycle latency, random request back-pressure, wrapping 4-beat refills), an
ITCM model (2-cycle latency, random grant) and a consumer that pops every cycle, checks each
hart's instruction stream (PC, instruction, compressed flag) against a program image, resolves
JALs and sends redirects and updates. Programs are random mixes of 16- and 32-bit instructions
(straddling blocks) closing in a JAL loop, one per hart. Results at server-main, seed 5:

* one hart from the warm I-cache: 0.95 instructions per cycle, no mispredict after the first
  loop iteration (BTB-predicted loop);
* four harts from the I-cache, starting cold: 0.78 IPC over the first 3000 cycles; with random W
  redirects of hart 1 (29 redirects) 0.94 IPC, every hart's stream in order;
* one hart alone from the ITCM (70 % grant rate): 0.72 IPC.

Lint: Verilator ``-Wall`` and slang clean at server-main and (through a wrapper) bringup-min;
Verible format; Yosys ``proc; check -assert`` clean. Not run: conditional branches through
gshare, return-stack prediction, faulting regions and ITCM errors in simulation, the misfetch
refetch path; the unit test of record is written by verification from this chapter.

Residue register and redirect stop (the revision before the port turns), run on the tree with
both, seed 1:

* ``make test TESTS=cmp`` (``cmp_directed`` and ``cmp_random`` in both configurations,
  ``cmp_ipc`` in server-main; the compute core against its reference model): pass. Line coverage
  of those runs reaches both loads of the residue (from the head block after a pop: 12,512
  times; from a written block: 17,148 times).
* ``make test TESTS="top_ipc top_ipc4"``: pass; one hart 0.767 IPC from the I-cache (0.713
  before: its CRC32 loop has 32-bit instructions straddling blocks), 0.518 from the DTCM; four
  harts 1.000 and 0.833, as before.
* ``make test TESTS=top_ctq`` (the context broadcast with the driver's restore routine at
  offsets 0, 2, 4 and 6 on the compute harts): worst 188 cycles of the sixteen runs; 221 cycles
  on the front end before this change (restore routine at offset 6, where every pop straddles
  two blocks: the head block held an entry for one halfword, and the harts ran out of fetched
  pops whenever the control core's fetches took the ITCM).
* ``make lint.idscp_fe_top`` (both configurations), ``make lint-format lint-structure``,
  ``make elab.idscp_fe_top``: clean.
* ``make synth SYNTH_TOP=idscp_fe_top`` (server-main, slow corner, before placement, inputs and
  outputs at 30 % of the period): 45,597 cells, 6,165.5 um^2, worst setup slack 61.77 ps (from
  the input ``seg_attr_i`` through thread select, the BTB and the next-PC multiplexer into a PC
  register), worst register-to-register slack 673.44 ps. The same run on the front end before
  this change: 36,833 cells, 5,240.4 um^2, worst slack -7.15 ps (from the input ``fetch_en_i``
  on the same path), register-to-register 561.40 ps. The fetch buffers grew from 246 to 304
  um^2 each; the rest of the difference is the BTB and gshare (unchanged code) sized differently
  by the synthesis of the thread-select path. The unit alone therefore has less than 250 ps of
  margin on the paths from its inputs at the 30 % budget, before and after this change; in the
  complex those inputs come from registers (the segment table) or a few gates after them (the
  hart control's fetch enable).

Port turns (this revision), seed 1:

* ``make test TESTS="top_itcm_fair"`` (harts 1 and 2 spinning in cached code, hart 3 spinning
  and hart 4 looping in the ITCM under the control core's ITCM fetches): pass; hart 4 retires
  1,240 to 1,251 records per 5,000-cycle window, hart 3 622 to 632.
* ``make test TESTS="top_ctq top_ipc top_ipc4 top_stream"``: pass; broadcast worst of the
  sixteen placements 192 cycles, IPC 0.767 (one hart) and 1.000 (four harts), streaming 3.98
  bytes/cycle.
* ``make synth SYNTH_TOP=idscp_fe_top`` (as above): 45,264 cells, 6,029.2 um^2, worst setup slack
  -18.04 ps on the same path (from the input ``seg_attr_i`` through the source decode, thread
  select, the select's buffer tree, the PC multiplexer, the BTB and the next-PC multiplexer into
  a PC register; 27 failing endpoints, all PC register bits), worst register-to-register slack
  588.84 ps. The turn registers enter the eligibility terms as side inputs from flops; their
  next state ends in the turn registers. In the complex the source decode's inputs come from the
  segment table's registers.
