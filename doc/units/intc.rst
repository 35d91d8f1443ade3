====================================
Interrupt controller and timer
====================================

``idscp_intc_top`` (``rtl/intc``) holds the external-interrupt controller of all harts (targets
0..N: hart 0 is the control core, harts 1..N the compute harts), the 64-bit machine timer with one
compare register per hart, the software-interrupt bits and the store bus-error latch of every
hart (the control core's posted register-bus stores and the compute harts' stores). It serves
two register blocks of the shared segment: the interrupt controller (INTC, ``0x0020_0000``) and
the timer (TIMER, ``0x0020_1000``). One clock (``clk_core``), one asynchronous active-low
reset.

S is ``Cfg.irq_sources`` (64 in server-main, 16 in bringup-min), N is ``Cfg.num_cmp_harts``
(4 and 2). Cycle numbers below are ``clk_core`` cycles; "cycle c" is the clock period that ends
with a rising edge, and a register written at that edge shows its new value from cycle c + 1.

Interface
=========

================== ========= ================================================================
port               direction description
================== ========= ================================================================
clk_i, rst_ni      in        core clock, active-low asynchronous reset
irq_i[S-1:0]       in        external interrupt sources, asynchronous to ``clk_i``;
                             synchronized inside by ``idscp_sync`` (two flops)
rb_req_valid_i     in        INTC block request (block offset in addr[11:0], decoded on
                             addr[11:2])
rb_req_ready_o     out       low for the two cycles after an accepted claim, high otherwise
rb_req_i           in        ``rb_req_t``; master and hart are used for the access rules
rb_rsp_valid_o     out       one-cycle response pulse: one cycle after the request (three
                             cycles for a claim read)
rb_rsp_o           out       ``rb_rsp_t``; rdata = 0 for writes and error responses
tmr_req_valid_i    in        TIMER block request (decoded on addr[11:2])
tmr_req_ready_o    out       always 1
tmr_req_i          in        ``rb_req_t``
tmr_rsp_valid_o    out       response exactly one cycle after each request
tmr_rsp_o          out       ``rb_rsp_t``
bus_err_i[N:0]     in        store bus-error pulse of hart h at index h (0 = control core,
                             ``bus_err_o`` of ``idscp_cc_core``; 1..N compute harts)
                             (``clk_i``)
meip_o[N:0]        out       external interrupt of target t (index = hart id), from a flop
mtip_o[N:0]        out       timer interrupt of hart h, from a flop
msip_o[N:0]        out       software interrupt of hart h, from a flop (MSIP bit 0)
bus_err_irq_o[N:0] out       latched store bus error of hart h at index h (INTC_BUSERR
                             bit h), from a flop; bit 0 drives the control core's local
                             interrupt ``CcLocalBusErr``
mtime_o[63:0]      out       current timer value, from flops
================== ========= ================================================================

No output depends combinationally on an input.

Registers
=========

Fields and reset values are in the register chapter (interrupt controller and timer sections).
The layout is the one of the maximum configuration (64 sources, 7 compute harts); the rules below
say what a smaller configuration does with the slots it does not have.

INTC block
----------

* PRIO[s] (``0x000 + 4s``, s = 0..63): bits [2:0], honours strobe 0. Slots s >= S read 0 and
  ignore writes (no error).
* PENDING[w] (``0x100 + 4w``, w = 0, 1): read only, bit i = pending bit of source 32w + i (bits
  of sources >= S read 0). Writes are ignored without error.
* EDGE[w] (``0x180 + 4w``): bit i = 1 makes source 32w + i edge triggered (rising edge), 0 level
  triggered (active high). Honours strobes byte by byte; bits of sources >= S read 0.
* BUSERR (``0x1C0``): bit h = store bus error of hart h (h = 0..N): bit 0 the control core
  (an error response to one of its posted register-bus stores), bits 1..N the compute harts;
  bits above N read 0. Write 1 to clear (byte 0 strobe needed). A write of the control core
  (or of any master other than a compute hart) clears every bit written 1, bit 0 included. A
  compute hart's write clears only its own bit (``rb_req_i.hart``, never bit 0); the other
  bits of its write data are ignored without error.
* Target block t at ``0x200 + 0x20t`` (t = 0..7), for t <= N:

  * T_ENABLE_LO (``+0x00``): bit i enables source i for t; T_ENABLE_HI (``+0x04``): bit i
    enables source 32 + i. Strobes byte by byte; bits of sources >= S read 0 (T_ENABLE_HI is a
    register in every configuration and reads 0 when S <= 32).
  * T_THRESHOLD (``+0x08``): bits [2:0], honours strobe 0.
  * T_CLAIM (``+0x0C``): read = claim, write = complete (see below). The complete acts on any
    write, whatever the strobes, and uses wdata[5:0].

* Access rules: PRIO and EDGE are read only for compute harts (a compute write is ignored
  without error). A compute hart (``master == RB_MST_CMP``) may read and write only its own
  target block (t == ``rb_req_i.hart``); any access of it to another target block is answered
  with error and has no effect (a claim read by the wrong hart claims nothing). The control core,
  EXT and DBG may access every target block; a read of T_CLAIM by the control core or EXT is a
  claim. A read of T_CLAIM by DBG (``master == RB_MST_DBG``, the debug system bus) is a *debug
  claim read*: it returns the value a claim would return but claims nothing (see Delivery and
  claim). T_CLAIM is the only register of the two blocks whose read has a side effect.
* Errors: target blocks t > N, and every offset that is not listed above (for example
  ``0x108``, ``0x1C4``, ``0x210`` inside a target block) answer with error and have no effect.

TIMER block
-----------

* MTIME_LO (``0x000``), MTIME_HI (``0x004``): the 64-bit timer. Strobes byte by byte. Compute
  writes are ignored without error.
* MTIMECMP_LO[h] (``0x100 + 8h``), MTIMECMP_HI[h] (``0x104 + 8h``), h = 0..N: reset all ones,
  strobes byte by byte.
* MSIP[h] (``0x200 + 4h``), h = 0..N: bit 0 (strobe 0), drives ``msip_o[h]`` from the next cycle.
* Access rules: every master may read every register. A compute hart may write only its own
  MTIMECMP and MSIP (h == ``rb_req_i.hart``); its write to another hart's MTIMECMP or MSIP
  answers with error and has no effect.
* Errors: slots of harts h > N and every other offset.

Gateway
=======

Each source has a two-flop synchronizer, a previous-value flop (edge detection), a pending bit,
an in-service bit and the number of the target that claimed it (owner). ``sync[s]`` is the
synchronizer output. A source is *eligible* when pending and not in service. In every cycle:

* Level source (EDGE bit 0): the pending bit follows the input: ``pending`` becomes
  ``sync && !in_service`` (with the in-service value of the next cycle, so a claimed level
  source is not pending, and after its complete it is pending again in the next cycle if the
  input is still high). A level source whose input falls before a claim is no longer pending.
* Edge source (EDGE bit 1): a rising edge of ``sync`` (``sync && !previous``) sets the pending
  bit; a claim clears it. A rising edge in the claim cycle keeps the bit set (the new edge is
  remembered). An edge while the source is in service sets the pending bit, but the source is
  not eligible until its complete: it becomes claimable again after the complete. Several edges
  before a claim merge into one pending request.
* Changing EDGE applies the other rule from the next cycle; a pending bit left over from the old
  rule is not cleared by the change for an edge source. Change EDGE while the priority of the
  source is 0.

Delivery and claim
==================

A source s is a *candidate* of target t when it is eligible, enabled for t (T_ENABLE), and its
priority is above t's threshold (PRIO[s] > T_THRESHOLD[t]; priority 0 is never delivered).

* ``meip_o[t]`` is high when target t has a candidate (in the state two cycles earlier, see
  latencies).
* The claimable source of t is the candidate with the highest priority; among candidates of
  equal priority the lowest source index wins.
* Claim: a read of T_CLAIM[t] accepted in cycle c is answered in cycle c + 3 (``rb_req_ready_o``
  is low in cycles c + 1 and c + 2, so no other INTC request is taken meanwhile). The search
  result used is the claimable source of t in the state of cycle c. In cycle c + 2 (the commit
  cycle) the block checks that this source is still a candidate of t; if so, the source becomes
  in service with owner t, its pending bit clears (edge) or drops (level), and the response is
  ``rdata[31] = 1``, ``rdata[5:0] = s``. Otherwise (no candidate in cycle c, or the source
  stopped being a candidate in cycles c + 1 .. c + 2, for example a level input that fell) the
  response is ``rdata = 0`` (valid clear) and nothing changes.
* Debug claim read: a read of T_CLAIM[t] by DBG accepted in cycle c runs like a claim (ready low
  in cycles c + 1 and c + 2, answer in cycle c + 3, the same search result and the same check in
  cycle c + 2) and returns the same ``rdata``: ``rdata[31] = 1`` and ``rdata[5:0] = s`` when s is
  still a candidate of t in cycle c + 2, else 0. It commits nothing: pending, in service and owner
  of every source are unchanged, ``meip_o`` is not affected, and a claim that follows returns the
  same source.
* Races: the claims of two targets (or two claims of one target) are taken one after the other,
  the second at the earliest in cycle c + 3, when the first claim's state change is visible. The
  second claim therefore never returns the source the first one took: it returns the next
  claimable source, or 0 with valid clear when there is none.
* Complete: a write of source number s (wdata[5:0]) to T_CLAIM[t] accepted in cycle c ends the
  service of s from cycle c + 1 if s is in service with owner t. A complete for a source that is
  not in service, that is owned by another target, or with s >= S is ignored (no error). The
  complete does not depend on the enables or the priority.
* Priority, enable and threshold changes do not affect a source in service; they take effect on
  delivery and on later claims.

Latencies
=========

* Input to meip: an ``irq_i`` change stable before the rising edge that ends cycle c (no
  metastability) reaches the synchronizer output in cycle c + 2, PENDING in cycle c + 3 (a
  PENDING read accepted in cycle c + 3 returns it), and ``meip_o`` in cycle c + 5. For a truly
  asynchronous input add up to one cycle.
* Register write to meip: a PRIO, EDGE, T_ENABLE, T_THRESHOLD or complete write accepted in
  cycle c changes the state from cycle c + 1 and ``meip_o`` from cycle c + 3.
* Claim to meip: a claim accepted in cycle c commits at the end of cycle c + 2; ``meip_o[t]``
  reflects the claim from cycle c + 5. Between the claim's response (c + 3) and c + 5
  ``meip_o[t]`` may still be high although t has no candidate left; a claim then returns 0 with
  valid clear (a spurious claim, to be ignored by the handler).
* Claim to the next claimable source: the next claim can be accepted in cycle c + 3; its result
  already excludes the source claimed before.
* Bus error: a ``bus_err_i[h]`` pulse in cycle c sets BUSERR bit h and ``bus_err_irq_o[h]`` from
  cycle c + 1, for every h = 0..N alike. A pulse in the same cycle as a write clearing the bit
  keeps it set.

Timer
=====

* ``mtime`` increments by one every cycle. A write of MTIME_LO or MTIME_HI accepted in cycle c
  replaces the written bytes of that half from cycle c + 1; the other half counts on as if no
  write had happened (the high half takes the carry of the old low half).
* ``mtip_o[h]`` in cycle c + 2 is ``mtime >= MTIMECMP[h]`` (unsigned, 64 bits) with the values
  of cycle c: the compare is pipelined over two cycles.
* ``msip_o[h]`` is MSIP[h] bit 0 from the cycle after the write.
* Reset: ``mtime`` 0, MTIMECMP all ones, MSIP 0.

Microarchitecture
=================

* Source state: synchronizer, previous value, pending, in service and a 3-bit owner per source.
* Search: per target, the candidate vector is formed from flops and split into groups of eight
  sources; stage 1 finds the highest priority of each group (an 8-source comparator tree of 3-bit
  priorities, lowest index on ties) and registers priority and index; stage 2 reduces the up to
  eight group results the same way and registers the claimable source and its valid bit, which
  is ``meip_o``. Every path is at most three levels of 3-bit compares and multiplexers.
* Claim: one claim at a time; a flop taken with the claim holds whether the request came from
  DBG and gates the commit (the response is formed as for a claim); the commit compares the registered search result against the
  current state of that one source (a multiplexer per state bit and one 3-bit compare), so a
  claim never takes a source that a previous claim took or that stopped being a candidate.
* Timer: the low half increments every cycle; the carry into the high half is registered one
  cycle ahead (``low == all ones``), so each half is a 32-bit increment. The compare is split
  into 32-bit halves (high greater, high equal, low greater or equal) registered in stage 1 and
  combined in stage 2.
* Register reads are a decode of addr[11:2] registered into the response.

Verification status
===================

``make lint.idscp_intc_top`` (Verilator -Wall, slang, both configurations) and
``make elab.idscp_intc_top`` (Yosys) are clean. The directed smoke bench ``dv/unit/intc_smoke``
(``make test TESTS=intc_smoke``, server-main only) passes: input-to-meip latency (5 cycles),
claim latency (3 cycles), the tie rule, three claims in a row returning 5, 9, 3 and then 0, a
claim of a target without candidates, complete by a foreign target (ignored) and by the owner,
BUSERR set and clear, one decode hole. Not run: a unit test with a reference model, the timer
(no check at all), edge-triggered sources, compute-hart access rules, bringup-min simulation.
The concurrent assertions of the modules ran in the smoke bench only.

Since the smoke bench, the unit test ``dv/unit/intc`` (``make test TESTS=intc``, both
configurations, against the reference model ``dv/ref/idscp_ref_intc.sv``) passes; for BUSERR it
drives and checks bits 0..N, bit 0 included: a pulse on every bit, compute-hart clears (own bit
only, never bit 0), control-core clears, random pulses.

For the debug claim read: ``make lint.idscp_intc_top`` is clean; ``make test TESTS=intc`` passes
in both configurations with the reference model updated to this chapter (another engineer's
branch merged for the run; the model's debug T_CLAIM read returns the claim value and commits
nothing), and ``make test TESTS=top_intc`` passes in both configurations. The top-level test of
the debug read of T_CLAIM (``top_dbg_claim``) was not run: its bench did not build in that
merged tree (a probe of another unit's fast-page response).

``make synth SYNTH_TOP=idscp_intc_top`` (server-main, before placement, slow corner): 21,172
cells, worst setup slack 1,027.71 ps (timer register request input to the timer's carry flop),
worst register-to-register slack 1,454.73 ps at 2,500 ps.
