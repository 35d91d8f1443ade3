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

Every flop of the unit is an ``idscp_tmr_reg`` (three copies, bitwise vote, voted value written
back every cycle), except the two-flop input synchronizers (``idscp_sync``), which stay single and
are made harmless by the input filter (see Gateway and Triplication).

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
                             synchronized inside by ``idscp_sync`` (two flops) and
                             filtered (majority of three samples)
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
voter_err_o        out       ``err_event_t``: voter disagreements of the unit's registers,
                             one corrected event per cycle (``ERR_SRC_INTC_VOTER``), from a
                             flop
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

Each source has a two-flop synchronizer, an input filter, a previous-value flop (edge
detection), a pending bit, an in-service bit and the number of the target that claimed it
(owner). ``sync[s]`` is the synchronizer output in a cycle; ``sample1[s]`` and ``sample2[s]`` are
the values it had one and two cycles earlier (two registers). The gateway sees the *filtered
input*

  ``in = (sync && sample1) || (sync && sample2) || (sample1 && sample2)``

(the majority of the last three synchronized samples), and the previous-value flop holds the
filtered input of the cycle before (``previous``). A source is *eligible* when pending and not
in service. In every cycle:

* Level source (EDGE bit 0): the pending bit follows the filtered input: ``pending`` becomes
  ``in && !in_service`` (with the in-service value of the next cycle, so a claimed level
  source is not pending, and after its complete it is pending again in the next cycle if the
  input is still high). A level source whose input falls before a claim is no longer pending.
* Edge source (EDGE bit 1): a rising edge of the filtered input (``in && !previous``) sets the
  pending bit; a claim clears it. A rising edge in the claim cycle keeps the bit set (the new
  edge is remembered). An edge while the source is in service sets the pending bit, but the
  source is not eligible until its complete: it becomes claimable again after the complete.
  Several edges before a claim merge into one pending request.
* Changing EDGE applies the other rule from the next cycle; a pending bit left over from the old
  rule is not cleared by the change for an edge source. Change EDGE while the priority of the
  source is 0.

Input filter rule and minimum widths:

* A change of an input is taken when two of the last three synchronized samples show the new
  value; the filtered input changes only to the value of the newest sample. A level seen in only
  one sample between two samples of the other level is ignored.
* Without an upset, a level held for two consecutive samples is taken. An asynchronous input
  that holds a level for two clock periods plus the synchronizer's setup-and-hold window is
  sampled twice and is always taken.
* One upset of one synchronizer stage (either flop of ``idscp_sync``) corrupts one sample of
  ``sync``. One wrong sample can neither make nor hide a majority among samples that the source
  held steady: an input that did not change gives no edge and no level change, and an input
  level held for three consecutive samples is still taken (a window of three with one wrong
  sample keeps two right ones). The wrong sample can only move a change of the input by one
  cycle, or let a source pulse that was sampled once count as two samples.
* Minimum pulse width of an edge source: three ``clk_core`` periods (7.5 ns at 400 MHz) high,
  and as long low between two pulses that must both count. Such a pulse is sampled at least
  three times (two periods plus the setup-and-hold window suffice), so it is taken even with one
  synchronizer upset; a pulse of two samples is taken when no upset hits it. The same width
  applies to a level source's high and low phases.
* The filter adds one cycle to the input-to-pending latency (see Latencies).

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
  metastability) reaches the synchronizer output in cycle c + 2 and the filtered input in cycle
  c + 3 (two samples agree), PENDING in cycle c + 4 (a PENDING read accepted in cycle c + 4
  returns it), and ``meip_o`` in cycle c + 6. For a truly asynchronous input add up to one
  cycle; an upset of a synchronizer stage at the change moves it by at most one cycle (earlier
  or later).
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

* Source state: synchronizer (single), two filter samples, previous filtered value, pending, in
  service and a 3-bit owner per source.
* Search: per target, the candidate vector is formed from flops and split into groups of eight
  sources; stage 1 finds the highest priority of each group (an 8-source comparator tree of 3-bit
  priorities, lowest index on ties) and registers the priority and the index inside the group
  (3 bits; the group number is a constant); stage 2 reduces the up to eight group results the
  same way and registers the claimable source and its valid bit, which is ``meip_o``. Every path
  is at most three levels of 3-bit compares and multiplexers after a voter.
* Claim: one claim at a time; a flop taken with the claim holds whether the request came from
  DBG and gates the commit (the response is formed as for a claim); the commit compares the
  registered search result against the current state of that one source (a multiplexer per
  state bit and one 3-bit compare), so a claim never takes a source that a previous claim took or
  that stopped being a candidate. The two-stage search and the two cycles of ``rb_req_ready_o``
  low belong together: the next claim is accepted at the earliest in c + 3, and the result it
  uses (the state of c + 3) already holds the commit of c + 2. A deeper search would need ready
  low for as many more cycles; the commit check alone keeps a claim race-free at any depth.
* Timer: the low half increments every cycle; the carry into the high half is registered one
  cycle ahead (``low == all ones``), so each half is a 32-bit increment. The compare is split
  into 32-bit halves (high greater, high equal, low greater or equal) registered in stage 1 and
  combined in stage 2.
* Register reads are a decode of addr[11:2] registered into the response.

Triplication
============

Every flop of ``rtl/intc`` is an ``idscp_tmr_reg`` (three copies with keep attributes, a bitwise
majority vote, the voted value or the new value written to all three copies at every edge), with
one exception: the two flops per source of ``idscp_sync`` in the gateway (``u_gateway.u_sync``).
Next-state logic is single and reads the voted values. The unit keeps no array: every register
is flops, so no SECDED or scrubbing is needed.

The synchronizer stays single because three chains would resolve a changing input in different
cycles and report false disagreements. The input filter of the gateway (Gateway, Input filter
rule) makes one upset of either synchronizer flop harmless: it corrupts one sample, and the
majority of three samples ignores one wrong sample. The filter samples, the previous value and
everything after them are triplicated. A synchronizer upset is therefore never reported (the
copies after it all take the same wrong sample) and never visible.

Registers (server-main: S = 64, N = 4; bits per register, each held three times):

.. list-table::
   :header-rows: 1

   * - instance (below ``idscp_intc_top``)
     - kind
     - bits
   * - ``u_gateway.u_sample1_q``, ``u_gateway.u_sample2_q``
     - input filter samples
     - 64 + 64
   * - ``u_gateway.u_level_q``
     - previous filtered
     - 64
   * - ``u_gateway.u_pending_q``
     - pending bits
     - 64
   * - ``u_gateway.u_in_service_q``, ``u_gateway.u_owner_q``
     - claim state
     - 64 + 192
   * - ``u_regs.u_prio_q``, ``u_regs.u_edge_q``
     - control
     - 192 + 64
   * - ``u_regs.gen_tgt[t].u_enable_q``, ``.u_thr_q``
     - control (per target)
     - 5 x (64 + 3)
   * - ``u_regs.u_buserr_q``
     - record (BUSERR)
     - 5
   * - ``u_regs.u_claim_p1_q``, ``u_claim_p2_q``, ``u_claim_tgt_q``, ``u_claim_dbg_q``
     - claim in flight
     - 1 + 1 + 3 + 1
   * - ``u_regs.u_rsp_valid_q``, ``u_regs.u_rsp_q``
     - INTC response
     - 1 + 33
   * - ``gen_target[t].u_search.gen_group[g].u_grp_prio_q``, ``.u_grp_leaf_q``
     - search stage 1
     - 5 x 8 x (3 + 3)
   * - ``gen_target[t].u_search.u_valid_q``, ``.u_id_q``
     - search stage 2
     - 5 x (1 + 6)
   * - ``u_timer.u_mtime_lo_q``, ``u_mtime_hi_q``, ``u_carry_q``
     - counter
     - 32 + 32 + 1
   * - ``u_timer.gen_hart[h].u_cmp_lo_q``, ``u_cmp_hi_q``, ``u_msip_q``, ``u_cmp_s1_q``,
       ``u_mtip_q``
     - compare, MSIP, mtip
     - 5 x (32 + 32 + 1 + 3 + 1)
   * - ``u_timer.u_rsp_valid_q``, ``u_timer.u_rsp_q``
     - TIMER response
     - 1 + 33
   * - ``u_voter_err_q``
     - voter event
     - 1

Total 1,868 triplicated bits (5,604 flops) and the 128 single synchronizer flops: 5,732 flops
in the Yosys synthesis of ``lint/tmr_check.py`` (run on ``idscp_intc_top`` with the
``elab-tmr`` rule, ``make elab-tmr.idscp_intc_top.main TMR_TOPS=idscp_intc_top``): 1,868
triplicated bits, no bit with a missing copy, and 128 flops outside a triplicated register,
which are the 64 ``meta_q`` and 64 ``sync_q`` flops of ``u_gateway.u_sync``.

Voter event (``voter_err_o``): the ``err_o`` of every ``idscp_tmr_reg`` of the unit is ORed into
one disagreement flag per cycle and registered in ``u_voter_err_q``. A disagreement in cycle t
gives ``voter_err_o.valid`` = 1 in cycle t + 1, with ``src`` = ``ERR_SRC_INTC_VOTER``, ``sev`` =
``SEV_CORRECTED``, ``hart``, ``addr`` and ``syndrome`` 0; the event register's own disagreement
is folded into the next cycle's event. An upset of one copy is masked by the vote and
overwritten at the next edge, so one upset gives exactly one event, whatever the register and
whether or not it is loaded in that cycle. ``valid`` is 0 in reset.

Verification status
===================

Run on this revision:

* ``make lint.idscp_intc_top`` (Verilator -Wall and slang, with and without
  ``IDSCP_BRINGUP_MIN``), ``make lint-format lint-structure`` and ``make elab.idscp_intc_top``
  (Yosys): clean. ``grep -rnE 'always_ff|always_latch|always *@' rtl/intc`` finds nothing (the
  two flops per source of ``idscp_sync`` are in ``rtl/common``).
* Triplication (see Triplication): 5,732 flops, 1,868 triplicated bits with three copies each,
  the 128 synchronizer flops the only others. ``lint/tmr_check.py`` as it stands exits 1 on
  them, since it does not yet know the crossing cells.
* ``make test TESTS=intc`` (seed 1), both configurations, against the reference model
  ``dv/ref/idscp_ref_intc.sv`` (with the input filter of this chapter): passes. Server-main:
  1,894,102 checks, 11,063 valid claims, 7,035 upsets of copies with 7,035 voter events and none
  in any other cycle, 400 synchronizer flips of stable inputs and 12 around a minimum-width
  pulse; bringup-min: 1,867,734 checks, 9,319 valid claims, 7,069 upsets, 7,069 events. Measured
  latencies: input change to ``meip_o`` 6 cycles, register write to ``meip_o`` 3, claim to
  ``meip_o`` falling 5, claim to the next accepted claim 3.
* Planted faults, each applied to a copy of the tree (server-main run of ``tb_intc``): the input
  filter replaced by the one-cycle-delayed synchronizer output (``in = sample1``, latency
  unchanged) fails in the synchronizer-upset phases (claims and PENDING of stable inputs that a
  flipped stage changed, and pulses lost around a flip); ``voter_err_o.valid`` tied to 0 fails
  (7,035 missing events); the timer's disagreement left out of the event fails.
* ``make synth SYNTH_TOP=idscp_intc_top`` (server-main, before placement, slow corner, at
  2,500 ps): 37,861 cells, 5,732 registers, worst setup slack 1,108.65 ps (register-bus request
  input through a complete to a pending bit), worst register-to-register slack 1,372.14 ps
  (the claim's target register through the commit check to the owner register). Both keep more
  than the 250 ps margin with the voters, so the priority search keeps its two stages.
* Top level, both configurations (``make test TESTS="top_intc top_intc_thresh top_dbg_claim
  top_emu_thresh"``, seed 1): all pass; ``top_intc_thresh`` measures input to ``meip_o`` 6
  cycles, T_THRESHOLD write to ``meip_o`` 3, claim to ``meip_o`` 5, claim to its response 3.

Not run on this revision: other seeds, the fault-injection campaign (its target list does not
yet hold the unit's copies), formal proofs of the unit.
