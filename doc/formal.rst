===================================
Formal proofs of control blocks
===================================

A few small control blocks are proved with SymbiYosys: the three arbiters and the FIFO of
``rtl/common``, the TCM port multiplexer of ``rtl/top``, and the timed-out ID table of the AXI
manager (``rtl/axi``). One proof covers a property of a whole unit: the AXI manager
(``idscp_axim_top``) never sets a starved flag of its top-level arbiter in the complex. Every
proof is unbounded: either k-induction (engine ``smtbmc``) or property-directed reachability
(engine ``abc pdr``). Each parameter set is proved with both engines, except two sets of the ID
table and the AXI manager (see below). A bounded check alone, a timeout or an
undecided induction never counts as a pass. The files are in
``dv/formal`` (wrappers, ``.sby`` files, ``formal.mk``) and ``dv/unit/formal_<block>``
(simulation benches of the same properties, run by ``make test``). The combinational proof in
``dv/formal/pd_equiv`` (the fetch buffer's issue predecode against the compute pipeline's
decode, Yosys ``sat -prove``; compute-core front end chapter) is run by hand with its
``run.sh`` and is not a job of ``make formal``.

.. contents::
   :local:

Method
======

Wrappers
--------

Each block has a wrapper ``dv/formal/<block>/idscp_fv_<block>.sv``. It instantiates the
block unchanged and holds the reference models, the assumptions and the assertions. Every
input of the wrapper is free: the solver chooses it in every cycle. Values that must stay fixed
for a whole trace (the watched requester, the mode of the starvation check) are free inputs
too, assumed equal to their value in the previous cycle. The proof therefore covers every
choice.

The properties are written once, with the macros of ``dv/formal/idscp_fv.svh``:

* Under ``FORMAL`` (Yosys ``read_slang``), ``FV_ASSERT`` and ``FV_ASSUME`` become immediate
  assertions and assumptions on the current values, checked in every step outside reset.
  ``FV_RESET_FIRST`` assumes reset in the first step. Yosys proves only single-expression
  properties, so a property over two cycles compares with a flop of the wrapper that holds the
  previous value.
* In simulation (Verilator), the same macros expand to the concurrent ``IDSCP_ASSERT`` and
  ``IDSCP_ASSUME`` of ``rtl/common/idscp_assert.svh``. Each wrapper also states its two-cycle
  properties in temporal form (``|=>``, ``$stable``, ``$past``), for simulation only.

The proofs read the RTL with ``SYNTHESIS`` defined. The blocks' own concurrent assertions use
``|->`` and ``disable iff``, and ``read_slang`` would leave them out without a warning. Each
wrapper states those assertions again, in the form Yosys proves.

Asynchronous resets are handled by SymbiYosys's default ``async2sync`` step. The reset input is
free after the first step, so a reset can come at any time in a trace.

Reference models and watched elements
-------------------------------------

* Counters, pointers and grants are compared with reference models in the wrapper. These
  models follow the rules written in the block headers and use only port signals.
* Bounds on waiting (round-robin fairness, starvation limit) are checked on a watched requester
  ``watch_i``. It is a free index held for the whole trace, so every requester is covered.
* FIFO order uses a watched slot. ``track_i`` (free) picks any one pushed word. The wrapper
  stores that word's data and the number of words ahead of it, which is the count at the push
  minus a pop in the same cycle. Each pop lowers this number. When it reaches zero, the word
  must be at the head of the queue. Since the choice is free, every word of every trace is
  covered.

Induction lemmas
----------------

k-induction also needs invariants that relate the wrapper's state to the block's internal
state. Examples are the pointer of the round-robin arbiter, the FIFO pointers and storage
entries, and the hold state and response pipeline of the port multiplexer. The wrapper reads
these internal signals through hierarchical references and asserts them as lemmas. They are
proved like every other property. ``abc pdr`` needs no lemmas, but it proves them as well.

Blocks and properties
=====================

idscp_prio_arb
--------------

Fixed priority, no state. The proof is one step for every request vector (k = 1). Parameter
sets: N = 1, 4, 7.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``GntOneHot0``
     - at most one grant
   * - ``GntOnlyRequested``
     - no grant to a requester that does not request
   * - ``GntWhenRequested``
     - a grant whenever some requester requests
   * - ``GntLowest``
     - the grant is the lowest-index request
   * - ``IdxMatchesGnt``
     - ``gnt_idx_o`` is the index of the grant, zero without a request

idscp_rr_arb
------------

Parameter sets: N = 2, 3, 5 (3 and 5 are not powers of two, so the pointer has unused
values). k = 12. Assumed: reset first; ``watch_i`` < N and held.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``GntOneHot0``, ``GntOnlyRequested``, ``GntWhenRequested``, ``IdxMatchesGnt``
     - grant shape (as for the fixed-priority arbiter)
   * - ``GntFirstFromPtr``
     - the grant is the first request at or after the reference pointer, wrapping around
   * - ``PtrMatchesRef``
     - the block's pointer equals the reference pointer and stays below N. After a consumed
       grant (``advance_i`` with a request), the reference pointer moves to the requester after
       the granted one.
   * - ``FairBound``
     - while ``watch_i`` requests and its own grant is not consumed, at most N - 1 grants of
       other requesters are consumed. A requester that keeps requesting is therefore served
       within N consumed grants.
   * - ``FairServed``
     - after N - 1 such grants, a still requesting ``watch_i`` holds the grant
   * - ``FairInv`` (lemma)
     - the count of grants to other requesters plus the distance from the pointer to
       ``watch_i`` stays below N

idscp_starve_arb
----------------

Parameter sets: (N, CntW, CntMask) = (2, 2, default), (3, 2, default), (4, 3, default) and
(6, 2, ``6'b011100``), the counter mask of the TCM arbiters (requesters 0, 1 and 5 without a
counter). The default mask counts every requester but 0. k = 12. Assumed: reset first;
``watch_i`` < N and held; ``bound_i`` held. All properties except the bound hold for any
stimulus: any request pattern (a flagged requester may withdraw its request), any block and
advance, and a limit that may change in any cycle. The bound mode (``bound_i`` high) assumes the
conditions of the bound in the block header: advance in every cycle, ``limit_i`` held,
``watch_i`` counted or requester 0, and L' = max(``limit_i``, 1) at least m, the number of
counted requesters below ``watch_i`` (for requester 0: K, all counted requesters). A blocked
cycle that counts in b (``watch_i`` requests with its starved flag set; for requester 0: it
requests) is allowed only while b < L' - m. Other blocked cycles are free.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``GntOneHot0``, ``GntOnlyRequested``, ``IdxMatchesGnt``
     - grant shape
   * - ``GntNoneBlocked``
     - no grant while ``block_i``
   * - ``GntWorkConserving``
     - without a starved flag and without block, a request is granted
   * - ``GntExpected``
     - the reference grant: while a flag is set, the lowest flagged requester if it requests and
       nobody otherwise; without a flag, the lowest-index request
   * - ``Gnt0Independent``
     - requester 0's grant is ``req_i[0] && !block_i`` and no flag set: it does not depend on
       the other requests
   * - ``CntMatchesRef``, ``FlagMatchesRef``
     - every wait counter and starved flag equals the reference. A counted requester counts the
       cycles in which it requests and its grant is not consumed, saturating at 2^CntW - 1, and
       clears when the grant is consumed or the request drops. Its flag is set for the next
       cycle when the updated count is at least ``limit_i``. Other requesters never count.
   * - ``CntBounded``
     - every counter is zero, one above its previous value, or stays at the maximum
   * - ``StarveBound``
     - (bound mode) ``watch_i`` waits at most L' + m + b cycles (requester 0: K + b), so it is
       granted at the latest in the (L' + m + b + 1)-th cycle of its request. This is the bound
       of the block header, and it is tight: one cycle less fails, and a cover run reaches it
       with b = 2 (N = 4: requester 3 at L = 5, requester 0 at L = 6).
   * - ``StarveServed``
     - (bound mode) an unblocked ``watch_i`` that has waited that long holds the grant
   * - ``WaitCnt``, ``WaitFlag``, ``BlkBounded`` (lemmas)
     - the watched requester's counter is its saturated waiting count; in the bound mode its
       flag is set exactly when it has waited L' cycles, and b stays within L' - m

The bound needs L' >= m + b. With a smaller limit the starved requesters below ``watch_i`` can
take every grant: for N = 4, L = 1, requesters 1 and 2 are starved again two cycles after each
grant and requester 3 (m = 2) waits for ever; likewise requester 0 when L' < K. Requesters
outside the mask other than 0 have no bound.

idscp_fifo
----------

Parameter sets: (Width, Depth) = (1, 1), (4, 3), (8, 4). k = 8. Assumed: reset first.
``flush_i``, both handshakes and the data are free, including a push into a full queue and a
pop from an empty one.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``CountMatchesRef``
     - ``count_o`` equals the reference count, which stays within 0..Depth. The reference
       count is the pushes minus the pops since the last reset or flush; a push is
       ``in_valid_i && in_ready_o``, a pop is ``out_valid_o && out_ready_i``, and a flush drops
       a push of the same cycle.
   * - ``NoOverflow``
     - ``in_ready_o`` is low exactly when the count is Depth, whatever ``out_ready_i`` is
   * - ``NoUnderflow``
     - ``out_valid_o`` is low exactly when the count is zero
   * - ``PushPopHolds``
     - a push and a pop in the same cycle leave the count unchanged
   * - ``FlushEmpties``
     - after a flush the queue is empty
   * - ``OutHeld``
     - a word offered and not taken is offered again, unchanged
   * - ``OrderAhead``
     - the watched word stays behind exactly the words that were in the queue when it was
       pushed, minus those popped since
   * - ``OrderData``
     - when those words are gone, ``out_valid_o`` is high and ``out_data_o`` is the watched
       word: it comes out after exactly the words pushed before it
   * - ``PtrsInRange``, ``CountPtrs``, ``WatchedInMem`` (lemmas)
     - pointers below Depth; write pointer = read pointer + count (mod Depth); the watched word
       is in its storage entry

idscp_tcm_port_mux
------------------

Parameter sets: NumPorts = 2, 3 (the value used in ``idscp_top``), 4. k = 10. Assumed: reset
first; ``watch_i`` < NumPorts and held; requesters keep the valid/ready rule (a request that is
not taken stays valid and unchanged); the TCM side answers every taken request exactly
``TcmRspLatency`` cycles later and sends no other response (the contract in ``idscp_pkg``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``ReadyOneHot0``, ``ReadyOnlyValid``
     - at most one requester is taken per cycle, and only a valid one
   * - ``ReadyWhenOut``
     - a requester is taken exactly when the merged request is taken
   * - ``OutValid``
     - the merged request is valid exactly when some requester is valid
   * - ``OutForward``
     - the merged request is the request of the port that holds the grant
   * - ``OutHandshake``
     - the merged request keeps the valid/ready rule
   * - ``RspRoute``
     - a response goes to exactly the requester taken ``TcmRspLatency`` cycles before, with the
       payload of the merged port
   * - ``FairBound``, ``FairServed``
     - while ``watch_i`` is valid and not taken, at most NumPorts - 1 other requests are taken;
       after that many, ``watch_i`` holds the grant
   * - ``LockMatches``, ``PipeMatches``, ``FairInv``, ``FairHoldInv`` (lemmas)
     - the hold state matches a stalled merged request; the response pipeline matches the taken
       requests; the fairness count plus the pointer distance stays below NumPorts; once
       ``watch_i`` has waited, a held grant lies between the pointer and ``watch_i``

idscp_axim_xtab
---------------

Parameter sets: NumEntries = 1, 3, 8 (the manager uses one entry per transaction slot, 8 in
both configurations). k = 6. The solver is bitwuzla: yices does not decide the induction step
of the 8-entry table within the timeout. ``abc pdr`` decides only the 1-entry table within the
timeout, because the IDs are data words. The 3- and 8-entry tables are therefore proved by
k-induction alone. Assumed: reset first; the watched ID ``watch_id_i`` (any ID) is held; the
caller keeps the table's contract, that is, it pushes only with ``room_o`` high and never
pushes an ID that is already in the table. The block states this contract as its assertion
``a_push_new``. A reference bit tracks whether the watched ID is in the table and in which
direction; a reference count tracks the number of entries.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``SameIdWatched``
     - ``same_id_o`` of a source presenting the watched ID is high exactly when the ID is in
       the table
   * - ``RHitWatched``, ``BHitWatched``
     - an R beat or a B with the watched ID hits exactly when the ID is in the table with that
       direction (read or write)
   * - ``RHitOneHot0``, ``BHitOneHot0``, ``AllocOneHot0``
     - at most one entry hits R, at most one hits B, and the allocation is one-hot0
   * - ``IdUnique``
     - an ID is in at most one valid entry
   * - ``CountMatchesRef``
     - the number of valid entries equals the reference count, at most NumEntries. The
       reference count is the pushes minus the final responses (R with ``r_last_i``, or B)
       that hit.
   * - ``RoomMatches``
     - ``room_o`` is high exactly when an entry is free
   * - ``WatchedEntry`` (lemma)
     - the reference bit and direction match the table

idscp_axim_top arbiter
----------------------

The AXI manager's top-level arbiter ``u_top_arb`` (``idscp_starve_arb`` over control-core
fetch, control-core data and the group of the other five sources, limit 8) carries the cover
point ``CoverStarvedGrant`` (a grant while a starved flag is set). No test of the complex
reaches it; this proof shows that no input sequence can. Wrapper ``idscp_fv_axim_starve``
instantiates ``idscp_axim_top`` unchanged in a shipped configuration (tasks ``sm_ind``:
server-main, ``bu_ind``: bring-up). k = 8, solver bitwuzla. ``abc pdr`` did not decide the
property within the task's timeout of 280 s (two runs of server-main; the slot table holds eight
24-bit timers and the IDs), so the unit is proved by k-induction alone.

Assumed: reset first; the control-core sources present hart 0, epoch 0 and tag 0 (what the
control core's fetch and load-store units drive: they set no other value), so each has one AXI
ID; an R or B whose ID carries a control-core source follows AXI4: it has that source's ID,
comes in a cycle after an AR (R) or AW (B) handshake of the ID that has not had its final
response, and an R beat of these single-beat reads has RLAST; the XTAB retire command is not
written (its precondition, that the SoC has reset the path, is not modelled). Everything else is
free in every cycle: request valid and payload of all seven sources (a request may be
withdrawn), TIMEOUT and segment writes, AXI ready inputs, and R and B of the other sources with
any ID at any time.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``NoStarvedFlag``
     - the arbiter never sets a starved flag, so ``CoverStarvedGrant``
       (``starved_any && gnt_o != 0``) is unreachable
   * - ``GrpWaitBound``
     - the group's wait counter stays at 2 or below: the group waits only in a cycle in which a
       control-core source is accepted, and a source accepted in cycle t keeps its ID blocked
       (a busy slot that owes the response, or the timed-out ID table) until its final response
       arrives after its AR or AW handshake at t + 2 or later, so it is not accepted again
       before t + 4; two sources cannot fill three consecutive cycles
   * - ``CcdWaitBound``
     - control-core data's wait counter stays at 1 or below
   * - ``CcInflightOne``, ``CcInflightHeld``, ``CcRspRegistered`` (lemmas)
     - per control-core source: at most one transaction in flight (issue register, AR or AW
       slice, or handshaken without its final response); while one is, a busy slot with its ID
       owes the response or the timed-out ID table holds the ID; a registered response of the
       ID leaves nothing in flight
   * - ``ArSliceCount``, ``AwSliceCount`` (lemmas)
     - the AR and AW slices hold at most two entries and their pointers follow the count

Checks of the proof itself (runs of copies of the wrapper in ``build/``, not jobs of
``make formal``): the bound is tight (``GrpWaitBound`` with 1 instead of 2 fails in the base
case at step 3, a trace in which the group waits two cycles), and with the ID assumptions alone (no AXI4
rule for the control-core responses, so an R may come before its AR is sent) the base case fails
at step 4:
a response that arrives in the acceptance cycle frees the slot two cycles later, and
alternating control-core fetch and data then starve the group.

Running
=======

``make formal`` runs every task of every ``dv/formal/<block>/<block>.sby``. There is one task
per parameter set and engine: ``<set>_ind`` for k-induction, ``<set>_pdr`` for ``abc pdr``. The
jobs run in ``build/formal/<block>_<task>/``. Each job ends with one line, ``PASS`` or ``FAIL``,
and the summary goes to ``build/formal/results.txt``. A job passes only when all of these hold:

* sby exits with PASS;
* the task is in prove mode;
* the log reports an unbounded proof ("successful proof by k-induction", or PASS from
  ``abc pdr``).

A failed or undecided proof, an sby error, a missing tool (``sby``, ``yosys``,
``yosys-smtbmc``, ``yices-smt2``, ``bitwuzla``, ``yosys-abc``) or a job that exceeds
``FORMAL_TIMEOUT`` (300 s) fails the target. A counterexample is written to
``build/formal/<job>/engine_0/trace*.vcd``. One job runs with
``make formal FORMAL_JOBS=rr_arb.n3_ind``. The ``.sby`` files name their sources relative to
the repository root, so sby runs from there. The scripts set ``TMPDIR=/tmp``, because ABC can
hang on a long temporary path.

The simulation benches ``dv/unit/formal_prio_arb``, ``formal_rr_arb``, ``formal_starve_arb``,
``formal_fifo``, ``formal_tcm_port_mux`` and ``formal_axim_xtab`` instantiate the wrappers at
the same parameter sets. They drive random stimulus that keeps the assumptions, with the fixed
seed of ``make test``. The properties run there as concurrent assertions, next to the blocks'
own assertions. Each bench checks that the worst cases were reached: the fairness and
starvation bounds, a full FIFO, watched words delivered, stalls and responses of the
multiplexer, a full ID table, and hits of the watched ID. Each bench ends with
``TEST PASSED``. ``make test TESTS=formal`` runs all of them.

Results
=======

The two jobs of ``idscp_axim_top`` pass (``make formal FORMAL_JOBS="axim_starve.sm_ind
axim_starve.bu_ind"``: 22 s and 19 s). All 36 jobs of the other blocks pass: 6 blocks with 3
parameter sets each (4 for ``idscp_starve_arb``), each set
proved with both engines except the 3- and 8-entry ID tables (k-induction only). The whole
``make formal`` takes about 130 s when run sequentially on a loaded 8-core machine. The longest
jobs are ``abc pdr`` on ``idscp_starve_arb`` (4, 3) (26 s to 38 s), on ``idscp_tcm_port_mux``
NumPorts = 4 (about 27 s) and on ``idscp_rr_arb`` N = 5 (about 12 s). Every other job takes
10 s or less. Each bench builds and runs in 10 s to 20 s.

Each property set was checked against seeded faults in temporary copies of the RTL. Every fault
below was found, either as a base-case counterexample or as a failing simulation bench:

* a round-robin pointer that does not step past the grant;
* a starvation counter that does not clear on a consumed grant;
* a grant of requester 0 that looks at the other requests (the flags of requesting starved
  requesters instead of all flags);
* a priority chain that grants several requesters;
* a FIFO that writes storage on ``in_valid_i`` without ``in_ready_o``;
* a read pointer that does not wrap at a depth that is not a power of two;
* a port multiplexer without the hold state;
* a response routed from the wrong pipeline stage;
* an ID table that clears an entry on an R beat without ``r_last_i``;
* an ID table that ignores the direction on an R lookup;
* an ID table that allocates an entry that is in use.

Dropping the assumption that a pushed ID is new makes ``IdUnique`` fail.

A property made one step tighter also fails (fairness N - 2, starvation bound L' + m + b - 1).

Not covered
===========

* Only the listed parameter sets are proved. Other values of N, Depth or Width are covered only
  by the simulation tests.
* Structural claims of the headers are not proved: the FIFO's "no combinational path from any
  input to any output", and the latency of the multiplexer beyond the properties above.
* X propagation (the ``IDSCP_ASSERT_KNOWN`` checks) is not part of the proofs, which are
  two-valued. These checks run in simulation only.
* In ``rtl/axi``, only the timed-out ID table is proved, and of the whole manager only that
  its top-level arbiter never starves a requester in the complex (with the lemmas above). The
  transaction table ``idscp_axim_txn`` is not proved otherwise: it holds the credit pool (free
  slot mask), the time-out counters and the beat counters. The segment table is not proved
  either. The starvation proof has no simulation bench in ``dv/unit``.
