================================
Load-store unit and data cache
================================

The folder ``rtl/dcache`` holds the compute core's load-store unit (LSU): address decode, the
data cache, the miss status holding registers (MSHRs) with their line fill buffers, the next-line
prefetcher, the merging store buffer with the store update of cached lines, the parked-request
slots (one per compute hart) and the ports towards the TCM subsystem, the AXI manager, the
register bus and the hart fast page. The
top module is ``idscp_dc_top``; every module takes
``parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain``.

N is ``Cfg.num_cmp_harts``; per-hart vectors are indexed by h = hart id - 1.

Interface
=========

============================== ===== ====================== =======================================
signal                         dir   type                   meaning
============================== ===== ====================== =======================================
``clk_i``, ``rst_ni``          in    logic                  ``clk_core``, asynchronous low reset
``lsu_req_valid_i``            in    logic                  request in stage X
``lsu_req_ready_o``            out   logic                  accept (driven from flops only)
``lsu_req_i``                  in    ``lsu_req_t``          request payload (address computed in X)
``lsu_req_slot_i``             in    logic                  nothing behind the request (TCM slot)
``lsu_rsp_valid_o``            out   logic                  response in W, acceptance + 2
``lsu_rsp_o``                  out   ``lsu_rsp_t``          DONE / PARKED / FAULT
``lsu_rsp_next_o``             out   logic                  with ``lsu_rsp``: data in the next cycle
``lsu_commit_valid_i``         in    logic                  answer to ``lsu_rsp``, same cycle
``lsu_commit_i``               in    ``lsu_commit_t``       commit = 1 retire or park, 0 discard
``lsu_cpl_valid_o``            out   logic                  completion of a parked request
``lsu_cpl_ready_i``            in    logic                  completion accepted
``lsu_cpl_o``                  out   ``lsu_cpl_t``          data or fault of the completion
``hart_flush_i``               in    logic [N-1:0]          hart h's younger instructions are killed
``idle_o``                     out   logic [N-1:0]          nothing of hart h held in the LSU
``epoch_i``                    in    ``epoch_t [N-1:0]``    restart epoch of each hart
``restart_i``                  in    logic [N-1:0]          restart pulse of each hart (run control)
``resv_clear_i``               in    logic [N-1:0]          pulse: trap of hart h (reservation clear)
``seg_attr_i``                 in    ``seg_attr_t [15:0]``  segment table (AXI manager)
``fw_window_i``                in    ``fw_window_t``        private DTCM window (TCM subsystem)
``dc_enable_i``                in    logic                  data cache enable
``prefetch_enable_i``          in    logic                  next-line prefetcher enable
``dc_invalidate_i``            in    logic                  pulse: invalidate the whole cache
``ic_invalidate_o``            out   logic                  pulse: invalidate the I-cache (FENCE.I)
``ic_invalidate_busy_i``       in    logic                  I-cache invalidation in progress
``tcm_req_*``, ``tcm_rsp_*``   out   ``tcm_req_t/rsp_t``    compute data port of the TCM subsystem
``fill_req_*``, ``fill_rsp_*`` out   ``mem_req_t/rsp_t``    fills and prefetches (``MEM_SRC_DC``)
``sb_req_*``, ``sb_rsp_*``     out   ``mem_req_t/rsp_t``    store-buffer writes (``MEM_SRC_SB``)
``unc_req_*``, ``unc_rsp_*``   out   ``mem_req_t/rsp_t``    uncached loads (``MEM_SRC_UNC``)
``rb_req_*``, ``rb_rsp_*``     out   ``rb_req_t/rsp_t``     shared register segment (``RB_MST_CMP``)
``fp_req_*``, ``fp_rsp_*``     out   ``rb_req_t/fp_rsp_t``  hart fast page (``RB_MST_CMP``)
``ctq_peek_i``                 in    ``ctq_peek_t [N-1:0]`` context queue view of each hart
``ctq_pop_valid_o``            out   logic                  a committed pop answered from the peek
``ctq_pop_hart_o``             out   ``hart_id_t``          hart of that pop
``inj_data_i``, ``inj_tag_i``  in    ``inj_ctrl_t``         error injection, data and tag arrays
``inj_data_done_o``            out   logic                  data flip written (RAM write cycle)
``inj_tag_done_o``             out   logic                  tag flip written (RAM write cycle)
``bus_err_irq_o``              out   logic [N-1:0]          one-cycle pulse per store write error
``err_o``                      out   ``err_event_t``        D-cache error events (``ERR_SRC_DC``)
``err_upd_o``                  out   ``err_event_t``        store update merge corrections
``fw_err_o``                   out   ``err_event_t``        firewall events (``ERR_SRC_FIREWALL``)
``hpm_o``                      out   ``dc_hpm_t [N-1:0]``   performance-monitor taps (from flops)
``hpm_sb_full_o``              out   logic                  store buffer without room (from a flop)
``rcv_*``                      both  ``rcv_st_t/ld_t``      held stores of the recovery unit
                                                            (recovery unit chapter; 0 when not
                                                            connected)
``dc_clean_all_i``             in    logic                  pulse: clean-all command (``wb_dcache``)
``dc_flush_all_i``             in    logic                  pulse: flush-all command (``wb_dcache``)
``dc_maint_busy_o``            out   logic                  clean-all / flush-all in progress
``scrub_enable_i``             in    logic                  D-cache scrubber enable (``wb_dcache``)
``scrub_interval_i``           in    logic [15:0]           cycles between scrubber reads
============================== ===== ====================== =======================================

With ``Cfg.wb_dcache`` = 1 the ``fill_req`` / ``fill_rsp`` port also carries the eviction buffer's
write-back bursts (``write`` = 1, ``burst`` = 1) and their write acknowledges (section Write-back
segments); without it the five ports above are unused (outputs 0).

Performance-monitor taps (``Cfg.zihpm``; 0 without it), each set in the cycle after its event
(compute pipeline chapter, section Performance monitors, events 3 to 6): ``hpm_o[h].access``, a
committed pipeline load of hart h of class cacheable answered in W; ``hpm_o[h].miss``, such a
load answered PARKED without a store-buffer wait (it waits for a fill or replays after a
double-bit error); ``hpm_o[h].mshr_wait``, hart h's parked slot waits for a free MSHR;
``hpm_sb_full_o``, the store buffer cannot keep an entry for the store in X and each store in M
and W (the condition that drops ``lsu_req_ready_o`` for room).

Every request port (``*_req_valid_o``) is driven from flops (valid and payload) and keeps valid and
payload stable until accepted (asserted); its ready is used only as the load enable of the port's
output register and of the requester's state. Responses are never back-pressured; the unit
registers the store-buffer write acknowledges before it matches them. No input reaches an output
without a flop in between.

Pipeline handshake and timing
-----------------------------

* A request is accepted in cycle t (X) when ``lsu_req_valid_i`` and ``lsu_req_ready_o`` are both
  high. ``lsu_req_ready_o`` depends only on LSU flops, never on ``lsu_req_valid_i`` or
  ``lsu_req_i``. It is low when (a) the store buffer has no free entry beyond one for each store
  already accepted and not yet past W, or (b) for one cycle, when a replay of a parked load or a
  store update lookup has waited for three cycles while requests were accepted (starvation
  guard; array writes never wait for lookups). It is never low for more than one cycle in a row
  for reason (b).
* Every accepted request is answered by exactly one ``lsu_rsp`` in cycle t+2 (W), except a
  request of hart h while ``hart_flush_i[h]`` is high in cycle t or t+1: it is dropped (no
  response, no effect, no miss started), and a TCM load with the response slot: its
  ``lsu_rsp`` in t+2 with ``lsu_rsp_next_o`` high (status to be ignored) is followed, when
  answered with commit = 1, by its final ``lsu_rsp`` in t+3 (no pipeline request was accepted
  in t+1, so W holds none then), answered again with ``lsu_commit``.
* The pipeline answers every ``lsu_rsp`` in the same cycle with ``lsu_commit_valid_i`` and the
  same hart. Commit 1 with DONE: the instruction retires; with PARKED: the instruction waits for
  its completion; with FAULT: the instruction traps with this fault (its trap is taken); the only
  effect in the unit is the firewall event of a firewall fault (no store-buffer entry, park,
  queue pop or response-slot load). Commit 0: the request has no architectural effect and logs no
  firewall event (the instruction was flushed or restarted, or an interrupt, a parity stop, a
  debug entry or an exception of its own was taken; a started line fill still completes into the
  cache).
* Stores, AMO, LR, SC, FENCE, FENCE.I and every register, fast-page and uncached access take
  effect only after commit 1.
* A hart has at most one parked request. The pipeline does not commit any other request of that
  hart until the completion is accepted (asserted).
* ``lsu_cpl``: one completion per committed PARKED response, in any order between harts. Valid
  and payload are held until ``lsu_cpl_ready_i``; ``lsu_cpl_o`` is driven from flops. ``rdata``
  is the aligned and extended load data, the old word of an AMO or LR, 0 / 1 for SC success /
  failure, 0 for FENCE and FENCE.I. A completion with ``fault = 1`` carries ``cause`` (the
  pipeline uses the request address as mtval).
* ``epoch_i[h]`` change: a parked request of hart h that has not been issued is cancelled (no
  completion, also when its result is ready but not yet on ``lsu_cpl``); responses that belong
  to the old epoch are discarded. A request already issued into its port's output register stays
  presented until the port accepts it (a request is never withdrawn), and its response is
  discarded. A completion already presented on ``lsu_cpl`` stays until accepted: the run
  controller changes the epoch when it raises ``quiesce_req``, and the pipeline accepts and drops
  such a completion. Committed stores of hart h in the store buffer still drain.
* ``restart_i[h]`` pulse (the run controller's restart, also one forced by the quiesce timeout): the
  same cancel as an epoch change, in the current epoch. The parked request of hart h is cancelled in
  any state (waiting for a fill, an MSHR, the store buffer, its TCM response, its port, or with its
  result ready): no completion follows. A request already in its port's output register stays
  presented until accepted, and its late response completes nothing. The hart's new accesses
  proceed: one of another port at once; one of the same TCM, register-bus or fast-page port after
  the old response (these ports answer a hart in request order and in bounded time: the TCM at its
  fixed latency after the grant, the register bus from its on-chip register blocks, and the context
  queue's responder ends a waiting pop with an error while the hart is cancelled); an uncached load
  at once when the old uncached load is of an earlier epoch (an epoch change precedes every restart
  of the run controller), as its response is recognized by its AXI ID's epoch and dropped, whether
  it comes or not (with the AXI time-out off it may never come). Only an old uncached load of the
  present epoch (one cancelled by a restart pulse without an epoch change, such as one that the hart
  committed while it drained after the epoch change, or one of four epochs earlier: the epoch has
  two bits) holds the hart's next uncached load until its response, as the two have the same AXI ID.
  A TCM load issued from X keeps the hart's X-load flag until its response, which completes nothing.
  A replay of the cancelled slot still in M or W does not write the slot. Committed stores drain; a
  line fill that the hart started completes into the cache (its line is written and made valid only
  after its last beat, so lookups of other harts in that set see the old line or the new one, never
  a partial line). The pipeline answers the hart's responses after the pulse with commit = 0.
* ``idle_o[h]`` is high when hart h has no request in M or W, no parked request, no completion
  waiting on ``lsu_cpl``, no issued register, fast-page or TCM request without its response, no
  issued uncached load of its present epoch without its response (an uncached load of an earlier
  epoch is not waited for: its response is dropped), and no store-buffer entry whose write is not
  yet acknowledged (for a cacheable store: acknowledged and its cache line updated, see the ordering
  rules); a TCM read issued from X counts until its response arrives, also when its load did not
  commit. Line fills and prefetches are not counted (they complete on their own).

Response status
---------------

================================================== ========= ================================
request                                            status    completion / cause
================================================== ========= ================================
load, cacheable segment, cache or fill-buffer hit  DONE      data in W
load, cacheable, its doubleword's beat in W        DONE      data of the beat in W
load, cacheable, miss (or ECC / tag-parity error)  PARKED    data through ``lsu_cpl``
load, fill-buffer hit on a poisoned doubleword     FAULT     5 (load access)
load, ITCM / DTCM, response slot, accepted in M    DONE      data one cycle after W; poison: 5
load, ITCM / DTCM, TCM read issued from X          PARKED    data of the TCM response; poison: 5
load, ITCM / DTCM, TCM read not issued             PARKED    replayed (issued again from X)
load overlapping an own store-buffer entry         DONE      forwarded, if one entry covers it
load overlapping other entries (any hart)          PARKED    replayed after the entry's ack
load or store, shared register segment             PARKED    register bus after commit
context-queue pop, word available in the peek      DONE      word from ``ctq_peek_i`` in W
context-queue pop, hart not a destination          FAULT     5 (load access)
context-queue pop, no word available               PARKED    fast-page bus after commit
other load or store of the hart fast page          PARKED    fast-page bus after commit
load, external non-cacheable or device segment     PARKED    ``unc`` port after commit (1)
store, DTCM or external segment                    DONE      enters the store buffer at commit
store, AMO or SC to the ITCM                       FAULT     7 (store/AMO access), firewall event
store, AMO or SC to the private DTCM window        FAULT     7, firewall event
other AMO, LR, SC to the DTCM                      PARKED    TCM port after commit and drain (3)
AMO, LR, SC, external exclusive-capable segment    PARKED    exclusive sequence on ``unc`` (3)
LR to the ITCM; AMO, LR, SC elsewhere              FAULT     7, no firewall event (2)
FENCE, no unacknowledged store of the hart         DONE
FENCE otherwise                                    PARKED    when the hart's stores are acked
FENCE.I                                            PARKED    after stores, I-cache invalidation
CBO (Zicbom), cacheable external segment          PARKED    after stores, line operation (4)
CBO, TCM or non-cacheable / device segment         PARKED    after stores, no effect (4)
CBO, any other address                             FAULT     7 (store/AMO access) (4)
private segment, AXI subordinate block, hole       FAULT     5 (load) / 7 (store)
TCM window past the configured TCM size            FAULT     5 / 7
external segment with ``cmp_enable`` = 0           FAULT     5 / 7
================================================== ========= ================================

(1) An uncached load that overlaps an unacknowledged store-buffer entry of another hart waits
and replays after the next acknowledge, as a cacheable load does; its own hart's stores are all
acknowledged before it issues.

(3) An external segment is exclusive-capable when its ``excl`` and ``cmp_enable`` attributes
are both set (``Cfg.axi_exclusive`` = 1; with 0 the attribute does not exist and these requests
fault as in the row below). An SC to the DTCM that follows an LR or an SC of the same hart to
an exclusive-capable segment, with no LR to the DTCM in between, completes with 1 (failure)
without a TCM access (section Exclusive accesses).

(4) ``Cfg.wb_dcache`` = 1 only (section Write-back segments); a cbo request carries no data and
completes with ``rdata`` = 0.

(2) A compute AMO or SC is a write attempt, so the firewall rows apply to it as to a store (the
architecture's error table: the firewall keeps the compute core from writing the ITCM and the
private DTCM window, and the attempt is logged). An LR is a read: it is allowed in the private
window and is a plain access fault at the ITCM.

A parked load or register access that receives an error or poisoned data completes with
``fault = 1``, cause 5 (loads, LR) or 7 (stores, AMO, SC). With ``dc_enable_i`` = 0 cacheable
segments are treated as non-cacheable (loads through the ``unc`` port after commit).
Misaligned requests are not sent by the pipeline (it traps them in X); the LSU asserts this.

Ordering rules
--------------

* Stores enter the store buffer at commit (W, ``lsu_commit.commit`` = 1) and are visible to other
  harts when their write is acknowledged: the TCM response (DTCM) or the memory-port write
  acknowledge (external; registered on arrival and matched to its entry in the next cycle); for
  a cacheable segment with an OKAY acknowledge, when the store's bytes have also been written
  into the cache line (next bullet). A hart's own later loads see its stores at once: a load
  covered by a single overlapping entry of its hart is forwarded (DONE); any other overlap, and a
  load of the same hart right behind an overlapping store still in W, parks and replays after the
  next acknowledge. Loads of other harts that overlap an unacknowledged entry park the same way.
* A store of a hart merges into a queued entry of the same hart and doubleword (DTCM: the same
  32-bit word) until the entry is presented on its port: the memory port's valid for an external
  entry; for a DTCM entry, the cycle it is offered to the unit's TCM port arbiter (where X-stage
  loads may still win the port for up to three cycles). Device stores never merge; the device
  attribute applies to external segments only (DTCM stores merge). Entries issue in age order;
  device stores use one AXI tag per hart and therefore stay in order.
* Writes with different AXI IDs may be performed and acknowledged in any order, so an external
  entry is not issued while an older entry to the same doubleword (any hart) is issued and not
  acknowledged. Memory, the acknowledges and the cache line updates therefore see writes to one
  doubleword in the same order.
* On the OKAY acknowledge of a cacheable store the entry's bytes update the cache line if it is
  present (the two SECDED words of the doubleword are corrected, merged and re-encoded; the line
  stays valid, no refill). Until that update is done the entry still counts as unacknowledged:
  loads overlapping it forward or wait as above, FENCE waits, ``idle_o`` stays low. Updates are
  pipelined, one lookup per cycle, oldest acknowledged entry not yet taken first; each completes
  four cycles after its lookup grant (lookups wait while the pipeline issues every cycle), so a
  store acknowledge per cycle updates the cache. A line fill of that line in flight at the
  acknowledge is not allocated (its data may predate the write), and its fill buffer takes no new
  hits; this marking (the stale marking) reaches the MSHRs and the line-write register two cycles
  after the acknowledge arrives, so a fill requested up to two cycles after it may be dropped too.
  It drops a fill still receiving beats, a complete line waiting in its MSHR, and a line waiting
  in the line-write register; a line whose array write was granted by then, in that cycle
  included, is written (the store update finds it in the cache and merges the store: see the
  write stage). A fill requested later is allocated normally. An acknowledge with an error
  updates nothing.
* FENCE completes when every store of the hart is acknowledged. FENCE.I does the same, then
  pulses ``ic_invalidate_o`` for one cycle (one invalidation at a time across harts) and completes
  at the first cycle, from the second cycle after the pulse on, with ``ic_invalidate_busy_i`` low;
  the I-cache must raise busy by the cycle after the pulse if it needs more than one cycle.
* Register-bus, fast-page and uncached accesses, AMO, LR and SC (and each exclusive read and write
  of an exclusive sequence) issue after commit and after every
  store of their hart is acknowledged. A hart has at most one such access of its program
  outstanding (one parked request); after a cancel its accesses issued earlier stay outstanding
  until their responses, at most one per TCM, register-bus and fast-page port and one uncached
  load per epoch (restart bullet above).

Memory, TCM and register-bus ports
----------------------------------

* ``fill_req``: ``src`` ``MEM_SRC_DC``, ``tag`` = the MSHR index, ``hart``/``epoch`` of the
  requesting hart, ``addr`` = critical doubleword, ``burst`` = 1, ``size`` = 3,
  ``privileged`` = 1. ``Cfg.mshrs`` is at most four, the values of the port's two-bit ``tag``
  (``MemTagW``; checked at elaboration), so every MSHR has its own fill tag: an entry is reused
  only after its last beat (see Fill path), when the AXI manager has freed the transaction's ID,
  so the fills' AXI IDs stay unique; the response's tag names the MSHR. Requests leave in
  allocation order; an entry's request is presented from the cycle after its allocation (when no
  older request waits for the port) and held until accepted. Requests are not spaced: up to four
  fills are in flight, and their beats may arrive interleaved in any order between fills (AXI
  allows read data of different IDs to interleave); the unit takes one beat per cycle, from any
  fill, in every cycle. The beats of one fill arrive critical doubleword first, in wrapping
  order; a shortened completion (``last`` early, with ``error``) marks the missing beats bad.
  Fill responses are used whatever their epoch.
* ``sb_req``: ``src`` ``MEM_SRC_SB``, ``write`` = 1, single beat, ``wdata``/``wstrb`` lane aligned;
  an unmerged entry keeps the store's exact address and size, a merged one is sent with
  ``size`` = 3 at the doubleword address. ``tag`` is the entry index (mod 4), 0 for device
  stores. Acknowledges are matched by hart, epoch and tag to the oldest issued entry.
* ``unc_req``: ``src`` ``MEM_SRC_UNC``, ``tag`` 0, single beat with the load's address and size.
  The response is delivered when hart and epoch match the waiting slot. The exclusive reads and
  writes of LR, SC and AMO to exclusive-capable segments use the same port and ID (section
  Exclusive accesses): ``excl`` = 1, ``size`` = 2, the word's address; a write with
  ``write`` = 1, ``wdata`` in the word's lane and ``wstrb`` its four lanes.
* ``tcm_req``: ``master`` ``TCM_MST_CMP``, valid and payload from the port's output register.
  A request is loaded into the register in a cycle in which it is empty or accepted; from the
  next cycle it is presented until accepted (never withdrawn). Loads to the ITCM/DTCM windows
  are loaded in X (``op`` READ, ``be`` all ones, ``tag`` 7), speculatively (before the decode,
  whatever the flush), when no other such read of the hart is in flight; they are presented from
  M, so the data arrives after W (at the earliest three cycles after acceptance). A load sent
  with ``lsu_req_slot_i`` (the pipeline has nothing behind it) whose read the TCM accepts in M
  answers ``lsu_rsp_next_o`` in W, and its data (or fault) in a second ``lsu_rsp`` in the next
  cycle, W + 1, which the pipeline answers with a second ``lsu_commit``; any other TCM load parks
  (response status table). The reads with ``tag`` 7 are answered in grant order; each
  response completes the parked load of its hart, or is discarded when that load did not park
  for it (killed, forwarded, waiting for the store buffer, faulting). A TCM load not loaded in X
  parks and replays. Store-buffer writes use ``tag`` = 8 + entry, AMO/LR/SC ``tag`` = hart index
  (``be`` = the word's lanes, ``wdata`` the operand in its lane). An internal requester that
  loses to X loads three times in a row wins over them.
* ``rb_req`` / ``fp_req``: ``master`` ``RB_MST_CMP``, hart, full address, ``strb`` and ``wdata``
  in the word lane of the address. Register-bus responses are taken in request order. A
  fast-page response (``fp_rsp_t``) names its hart: it is delivered to that hart's parked access
  (for a slot cancelled meanwhile it completes nothing); responses of different harts come in any
  order (a pop waiting in the queue's responder delays no other hart). A response of any port
  reaches the hart's slot only when the slot waits on that port (an uncached one also only in its
  epoch): a late response of a cancelled access never completes the hart's next access.

Exclusive accesses
------------------

With ``Cfg.axi_exclusive`` = 1, LR.W, SC.W and the AMOs (all 32-bit, naturally aligned: the
pipeline traps a misaligned one) to an exclusive-capable external segment (``seg_attr_t.excl``
and ``cmp_enable`` set) become AXI exclusive accesses, as the AMBA AXI protocol specification,
section A7.2, defines them: an exclusive read and an exclusive write with the same ID, address,
size (one word) and length (one beat). With ``Cfg.axi_exclusive`` = 0 none of the logic of this
section exists and these requests fault (response status table).

Issue and ordering:

* The request parks at W like every atomic and acts only after commit 1, so it is
  non-speculative (the oldest of its hart). Each exclusive read and write issues only after
  every earlier store of the hart is acknowledged (the rule of every non-speculative access), on
  the ``unc`` port, whose ID is ``{MEM_SRC_UNC, hart, epoch, 0}`` for both accesses of a pair.
* A hart has one parked request, so at most one exclusive sequence per hart is in progress and
  at most one of its exclusive accesses is outstanding. Sequences of different harts proceed
  independently (their IDs differ in the hart field).

Line invalidation (the cache is write-through: a line is never dirty, so cleaning writes nothing
back):

* Before each exclusive read, and after each exclusive write answered EXOKAY, the line of the
  address is invalidated. The invalidation starts when no store of the hart in the store buffer is
  unacknowledged, so its marking drops no fill that such a store waits for (stores that the recovery
  unit still holds are not waited for here; the exclusive read waits for them, as for every store of
  the hart). It has two steps: (1) a stale marking of the line, the one that a cacheable store
  acknowledge makes (Ordering rules), taken in the first cycle in which the store buffer raises no
  marking: it drops every fill of the line still receiving beats, waiting in its MSHR or waiting in
  the line-write register, so no fill whose read may predate the exclusive write installs the line;
  (2) from the next cycle a lookup of the line through the store update pipeline, with priority over
  the store-buffer entries, under the store update's rules (fills of the set wait from the lookup
  request to its write, the lookup waits while the write register holds a fill of the set): if the
  line is present its way is invalidated (no error event). The invalidation completes in the cycle
  after the way clear (done of the store update pipeline).
* One invalidation is in progress at a time; slots that wait for one are served lowest hart
  first. A fill of the line requested after the marking is performed after the exclusive write's
  acknowledge and reads its data. Lines of other harts' stores are not affected.
* An invalidation that started is completed also when its slot is cancelled meanwhile; the
  cancelled slot does not wait for it.

Local reservation (per hart: valid, word address, epoch):

* An LR whose exclusive read is answered EXOKAY without error or poison sets the reservation to
  its address in the present epoch.
* Cleared by every SC of the hart, successful or not, whatever its target (the RISC-V A
  extension: an SC invalidates the hart's reservation): an SC to an exclusive-capable segment at
  its issue or at its immediate failure (below); an SC to the DTCM at its commit to the parked
  slot, both when it goes to the TCM subsystem and when it completes with 1 at once (the TCM
  subsystem clears its own reservation on every SC it executes); a faulting SC (misaligned, to
  the ITCM or the firewall window, to a segment without the exclusive-capable attribute or with
  ``cmp_enable`` = 0) by its trap.
* Cleared also by: a trap of the hart (``resv_clear_i``, the pipeline's one-cycle pulse after
  the trap), a restart pulse or an epoch change of the hart (a reservation of an earlier epoch
  is not valid), the issue of an AMO of the hart to an exclusive-capable segment, the commit of
  an LR of the hart to the DTCM, and the issue of a new LR of the hart to an exclusive-capable
  segment.
* Writes of other harts or other masters do not clear it: the subordinate's exclusive monitor
  decides, and answers the exclusive write with OKAY when the location was written in between.
  The hart's own stores go out with another ID (store buffer) and therefore, for a subordinate
  whose monitor follows section A7.2, also make the SC fail.
* The TCM subsystem's reservation: each hart keeps a flag, set by the commit of an LR or an SC
  to an exclusive-capable segment and cleared by the commit of an LR to the DTCM or a restart.
  While it is set, an SC to the DTCM completes with 1 without a TCM access: the TCM subsystem's
  reservation may still hold the address of an LR older than the hart's latest LR, or of an LR
  whose reservation a later SC to an exclusive-capable segment has ended (that SC does not reach
  the TCM subsystem).

Sequences and results:

* LR.W: line invalidation, exclusive read. EXOKAY: rd = the word, the reservation is set.
  OKAY: the subordinate does not support exclusive accesses at the address (section A7.2): load
  access fault (cause 5), no reservation, and the exclusive-access event with cause 6.
* SC.W: without a valid reservation of the same address in the present epoch it completes with
  rd = 1 at once: no bus access, memory unchanged. Otherwise the reservation is cleared and the
  exclusive write sent (the reservation's address, size 2, rs2 in its lane). EXOKAY: line
  invalidation, then rd = 0. OKAY: rd = 1; the subordinate has not updated memory.
* AMO: line invalidation, exclusive read (EXOKAY: the old word is kept, the new word is the AMO
  function of it and rs2, ``amo_apply``), exclusive write of the new word. EXOKAY: line
  invalidation, then rd = the old word. Write answered OKAY: exclusivity was lost between the
  read and the write, memory is unchanged, and the sequence repeats from the line invalidation.
  The number of attempts is the constant ``ExclAmoAttempts`` = 16 of ``idscp_dc_pkg`` (no
  register): when the sixteenth write is answered OKAY the AMO takes a store/AMO access fault
  (cause 7) with memory unchanged, and the exclusive-access event with cause 7 is logged. An
  exclusive read answered OKAY: fault (cause 7), no write, event with cause 6.

Errors (each ends the sequence; memory is unchanged unless stated):

============================================ ====================================================
case                                         result
============================================ ====================================================
read SLVERR, DECERR, response time-out       LR: cause 5; AMO: cause 7; bus error logged by the
                                             AXI manager (causes 1 to 3)
read EXOKAY or OKAY with RUSER poison        LR: cause 5; AMO: cause 7; nothing logged here (the
                                             poison was logged where it was detected)
write SLVERR, DECERR, response time-out      SC, AMO: cause 7; bus error logged by the AXI
                                             manager; memory may have been written
segment denied at the AXI manager            not reached (such a segment decodes as a fault:
                                             ``cmp_enable`` = 0)
read OKAY                                    LR: cause 5; AMO: cause 7; event cause 6
AMO write OKAY at the last attempt           cause 7; event cause 7
============================================ ====================================================

A faulting LR, SC or AMO writes no rd (the pipeline takes the trap with mtval = the address).

Restart and epoch:

* A restart pulse or an epoch change cancels the slot in any state of the sequence (no
  completion), as for every parked request, and clears the reservation. A request already in
  the port's output register stays presented until accepted; its response completes nothing
  (of an earlier epoch it is dropped by its ID's epoch; of the present epoch it only ends its
  pending access, which holds the hart's next access of the port until it arrives).
* Therefore an SC whose write was sent before the restart never reports success to the hart:
  its acknowledge is dropped. Such a write, and the write of an AMO cancelled after sending it,
  may still have been performed by the subordinate. An AMO cancelled between its read and its
  write sends no write.

Cost: an exclusive access adds the line invalidation (at least six cycles without competing
store updates) to the uncached access latency; an LR / SC pair at 20 cycles of AXI latency takes
about 2 x 30 cycles, an AMO about 60 cycles per attempt.

Write-back segments
-------------------

With ``Cfg.wb_dcache`` = 1 the segment table gives every external segment one of three policies;
with 0 none of the logic of this section exists (the cache is write-through for every cacheable
segment, the tag word has its parity bit, and the new ports are tied off).

==================================================== ============================================
segment attributes (``seg_attr_t``)                   policy of the compute harts' accesses
==================================================== ============================================
``device`` = 1                                        device (uncached, in order), as before
``cacheable`` = 0                                     uncached, as before
``cacheable`` = 1, ``wb`` = 0                         write-through, no write-allocate, as before
``cacheable`` = 1, ``wb`` = 1                         write-back, write-allocate
==================================================== ============================================

``wb`` is ``SEG[i]`` bit 20 (register chapter); it resets to 0 and reads 0 without
``Cfg.wb_dcache``. With ``dc_enable_i`` = 0 a write-back segment is treated as non-cacheable (as
every cacheable segment): its loads read memory and its stores are written through; firmware
issues a flush-all and waits for busy = 0 before it clears the enable. Firmware changes a
segment's ``wb``, ``cacheable`` or ``axi_base`` only after a flush-all (below) and while no compute
hart accesses the segment: lines that are dirty under the old attributes are otherwise written
back under the new ones, or never.

Line state and tag word:

* Each way of each set has a valid bit and a dirty bit, both flops (reset 0). Dirty implies valid
  (asserted). A line becomes dirty when a store of a write-back segment updates it, and clean
  when it is written back (eviction, clean or flush) or refilled.
* The tag RAM word is the tag and the dirty bit under SECDED: the (39,32) code of
  ``idscp_secded_39_32_enc`` over the 32-bit word ``{0, dirty, tag}``, of which the stored
  codeword keeps the tag, the dirty bit and the seven check bits (the zero bits are not stored).
  The dirty flop is the working copy (victim choice, clean-all, flush-all); the tag word's copy
  is written with it (fill: 0, store update of a clean line: 1, clean: 0) and read by the
  eviction buffer and the scrubber.
* A lookup compares the stored tag bits as read and checks the word's syndrome in parallel. A
  valid way with a non-zero syndrome never hits. If the way is clean it is invalidated (as the
  tag parity error of a write-through cache: corrected event, the request replays and refills);
  if it is dirty it is kept and named in the eviction request of the arrays (one request held at
  a time), which writes it back (its tag word corrected on the way) and invalidates it. Until then
  no miss of that set allocates an MSHR (the load waits as for the eviction buffer, below), and a
  store update or cache-block operation of the set is retried, so that no refill installs a line
  whose dirty copy is still in the cache. A double-bit data error found by a load or a store
  update in a dirty line is handled the same way: the line is written back (its uncorrectable
  word with WUSER poison) instead of being invalidated, and the load replays (it refills the line
  from memory, where the poisoned word now is) or the store update is retried.

Stores to write-back segments:

* A store enters the store buffer at commit and merges as every cacheable store. Its entry is not
  written to the memory port: when it reaches the issue pointer it is handed at once to the store
  update (as a write-through entry is after its OKAY acknowledge). The loads' forwarding and
  waiting rules, FENCE and ``idle_o`` count it as unacknowledged until its update is done.
* Update hit: the bytes are merged into the line (SECDED words corrected, merged and re-encoded,
  as before), the way becomes dirty, and the entry is acknowledged. No bus access.
* Write-allocate: a store of a write-back segment whose line misses in M, is in no MSHR or the
  line-write register and in no eviction buffer entry, and is not kept out of the cache by an
  exclusive sequence (Interplay), allocates a free MSHR for its line in W (critical doubleword =
  the store's), as a demand miss does, whether or not it commits, unless a parked load waits for an
  MSHR. Its store update then finds the fill in flight, is retried, and waits (no store update of a
  write-back segment is looked up, up to 63 cycles) until that line is written into the arrays; it
  then hits and merges.
* Update miss with no fill of the line in flight (no free MSHR at the store's W, a line kept out
  of the cache by an exclusive sequence, a fill dropped as poisoned or stale, or the line evicted
  or cleared before the update): the bytes go to the eviction buffer as a partial line write (a
  4-beat write burst of the line whose strobes are the store's bytes), fills of the line still in
  flight are marked stale (as by a write-through acknowledge), and the entry is acknowledged; the
  eviction buffer entry keeps the store's hart until its write-back is acknowledged (its hart's
  FENCE and non-speculative accesses wait for it: Cache maintenance). The line is not allocated;
  a later miss of it waits for the write-back and refills it with the store's bytes. An update
  miss while the eviction buffer is full is retried.
* Order: store updates keep the age order of the store buffer. When one is retried, every update
  that reaches G in the four cycles after it is retried too (they were taken before the retried
  entry is offered again). Only a retry for a reason of its own, outside those four cycles, starts
  them: the updates retried in them are offered again in the order they were taken, right behind
  the first, so a dense train of updates is retried once and then goes on.
* A store to a write-back segment is visible to the other harts when its update is done (hit) or
  when the eviction buffer holds it (miss): a load of another hart then misses and waits for the
  write-back (below).

Eviction buffer (``idscp_dc_evb``, ``EvbEntries`` = 2 entries of ``idscp_dc_pkg``):

* An entry holds a line address, the line as eight SECDED words and a byte strobe per byte (all
  set for a dirty victim, the store's bytes for an update miss). Entries are written back in the
  order they were taken, each as one 4-beat INCR write burst of the whole line (line-aligned
  address, ``size`` 3, beats in address order), on the D-cache's memory port (``MEM_SRC_DC``, the
  fills' port: section Memory, TCM and register-bus ports); ``tag`` = the entry index, ``hart`` 0
  and ``epoch`` 0, so that the write-backs' AXI IDs differ from every fill's (fills carry a
  compute hart). An entry is not sent while an older entry of the same line is not acknowledged.
* Each beat's two words are SECDED-decoded on the way out: a single-bit error is corrected (one
  corrected event per entry), a double-bit error sends the beat with ``wuser`` = 1 (AXI WUSER
  poison, AXI chapter) and logs one uncorrected event per entry. Only words with a strobe count
  (the other words of a store's partial line are not data). An entry frees at its write
  acknowledge; an acknowledge with error frees it as well (the AXI manager logs the bus error;
  the data is lost, as a write-through store's). Time-outs follow the AXI manager's rules.
* Victims: a fill whose victim way (the first invalid way, else the round-robin way) is dirty
  first evicts it: the line-write register waits while the way is read (one read of the arrays'
  lookup port, through the store update pipeline) into an eviction buffer entry and invalidated;
  the fill is then written into that way. The read miss that started the fill does not wait for
  the write-back: only the line-write register waits for the eviction buffer to take the victim
  (about six cycles, and while the eviction buffer is full). A clean victim is replaced as
  before, without any wait.
* A miss (demand load, replay, prefetch or write-allocate) to a line that an eviction buffer
  entry holds, or that is pushed into it in that cycle, does not allocate an MSHR until that
  entry is acknowledged: a demand load parks as waiting for the store buffer (``SLOT_WAIT_SB``)
  and replays at the next store-buffer acknowledge, eviction buffer free or line operation done;
  a prefetch or write-allocate is not made. Loads of such a line never hit the eviction buffer
  (the line is invalid in the cache).
* The push of the cycle is taken for this rule from the store update's G-stage flops, not from
  its decoders: a write-back entry's miss, an exclusive's invalidation and a line clean or flush
  exactly as pushed; a way operation (victim or eviction write-back, a clean-all or flush-all
  step, a scrubber check) with a dirty hit counts as a push of every line of its set, since the
  line it pushes (the corrected tag word's) and whether it pushes at all (not with an
  uncorrectable tag word; a scrubber check only with an uncorrectable word) come from the SECDED
  decoders late in the cycle. So in the one cycle of such an operation in G, a miss to another
  line of that set also waits as above, and a prefetch or write-allocate of it is not made (a
  write-back store then goes to memory as a partial line write, as when no MSHR is free). It
  cannot wait for ever: every line operation pulses its done two cycles after G, which wakes the
  loads waiting for the store buffer, and the replay decides again; line operations enter only
  an empty store update pipeline, at least four cycles apart.
* Every push into the eviction buffer marks fills of its line in flight stale (the marking of a
  write-through acknowledge), so that no fill whose data predates the write-back installs the
  line.

Cache maintenance:

* Zicbom (RISC-V Base Cache Management Operation ISA Extensions, Zicbom): ``cbo.clean``,
  ``cbo.flush`` and ``cbo.inval`` (MISC-MEM opcode, funct3 = 2, imm = 1, 2 and 0, rd = 0, the
  address in rs1, cache block = the 32-byte line) are decoded by the compute pipeline into
  ``LSU_CBO_CLEAN``, ``LSU_CBO_FLUSH`` and ``LSU_CBO_INVAL``. They act on the cache's lines
  whether or not the cache is enabled (``dc_enable_i``). The request parks, issues after
  commit and after every store of its hart is acknowledged, and operates on the line of the
  address: clean writes a dirty line back and keeps it valid and clean; flush writes a dirty line
  back and invalidates it; inval invalidates it without writing back (the Zicbom invalidate: a
  dirty line's stores are discarded; the harts run in machine mode, where the extension performs
  the invalidate). Flush and inval also mark fills of the line in flight stale (as an exclusive
  access's line invalidation). The request completes when no eviction buffer entry holds the line
  (its write-back is acknowledged). In a write-through segment clean does nothing and flush and
  inval invalidate. To the TCMs and to non-cacheable and device external segments (compute access
  enabled) the request completes without effect; to any other address (register segments, fast
  page, hole, ``cmp_enable`` = 0) it takes a store/AMO access fault (cause 7). With
  ``Cfg.wb_dcache`` = 0 the three encodings are illegal instructions.
* Clean-all and flush-all (``STATUS_DC_CTRL`` bits 3 and 4, commands of the control core): a walk
  over every set and way; a dirty way is written back through the eviction buffer (clean-all
  keeps it valid and clean, flush-all invalidates it); flush-all also invalidates every clean
  way. ``STATUS_DC_CTRL`` bit 8 (busy) is 1 from the command's pulse (the cycle after its write)
  until the walk has ended and the eviction buffer is empty. A command while busy (the pulse
  cycle included) is ignored. The walk takes one cycle per way
  without an operation and one store update pipeline pass (about five cycles) per way with one
  (clean-all: a dirty way; flush-all: every valid way); loads and stores of the harts go on during
  it (a line made dirty behind the walk stays dirty).
* Invalidate-all (``STATUS_DC_CTRL`` bit 2) clears every valid and dirty bit in one cycle: dirty
  lines are discarded without write-back. Flush-all is the command that keeps memory up to date;
  invalidate-all is for start-up and for recovery when the cache content is not trusted.
* FENCE and FENCE.I complete only when every store of the hart is acknowledged, every eviction
  buffer entry held when the request parked is acknowledged, and no eviction buffer entry holds
  bytes of a store of the hart (the partial line write of an earlier store whose update missed, also
  one pushed after the request parked; each entry keeps the hart of the store whose bytes it holds):
  write-backs taken before the fence, and the hart's own stores, are in memory before any later
  device or uncached access of the hart. The same wait applies to every access that waits for the
  hart's stores (register-bus, fast-page, uncached and atomic accesses, cache-block operations).
  Other entries pushed after the request parked are not waited for, so the wait is bounded (the hart
  commits no store while its request is parked). A FENCE does not clean the cache.

Scrubber (``idscp_dc_scrub``; ``STATUS_DC_SCRUB``: [0] enable, [31:16] interval):

* While enabled it checks one way every interval cycles (counted from the end of the previous
  check; values below 16 act as 16), walking the sets and ways in order, as a line operation of
  the store update pipeline (lowest priority of the line operations; it enters an empty pipeline
  like the others). Each valid way's tag word and eight data words are checked in G (eight
  (39,32) decoders and the tag word's). Clearing enable stops the walk after the check in
  progress; the position is kept.
* A single-bit error in a data word of a valid line is corrected in place (the row is rewritten
  with the corrected words), corrected event. A double-bit error: in a clean line the way is
  invalidated (uncorrected event, the next access refills); in a dirty line the line is evicted
  (written back with WUSER poison on the uncorrectable beat, uncorrected event) and invalidated.
* The tag word: a single-bit error is corrected in place (the tag word is rewritten with the
  row), corrected event; a double-bit error invalidates the way, uncorrected event when the line
  was dirty (its data is lost: its address is unknown), corrected when clean. A dirty flop that
  disagrees with the tag word's dirty bit is set (the line is treated as dirty: a spurious
  write-back is harmless, a lost one is not).
* The events use the serialiser's write-back kinds: uncorrected (a dirty line lost, a clean line
  with an uncorrectable word dropped: address the line, set and tag as known) and corrected
  (address the line; syndrome of the lowest word with an error, else of the tag word).

Interplay:

* Other masters see memory only. The control core's external accesses are uncached, the debug
  system bus and the AXI subordinate's masters reach memory through the AXI manager, and the
  I-cache refills from memory: none of them sees a dirty line. Debug system-bus reads of a
  write-back segment therefore see memory, not the D-cache; a debugger issues a flush-all
  (``STATUS_DC_CTRL``, through the system bus) and waits for busy = 0 before reading, and does the
  same before writing memory that a compute hart may have cached.
* Code written through a write-back segment: the writing hart executes ``cbo.clean`` (or
  ``cbo.flush``) of every written line, then FENCE.I (which waits for the write-backs and then
  invalidates the I-cache), as RISC-V Zicbom and Zifencei prescribe for a non-coherent
  instruction cache; another hart that executes the code also executes FENCE.I.
* Data shared with the control core or the SoC through a write-back segment: the compute hart
  cleans (producer) or flushes (consumer) the lines, or firmware uses flush-all.
* Restart and epoch change of a hart: dirty lines stay (they hold committed stores and belong to
  no hart); eviction buffer entries are written back whatever the epoch. The hart's committed
  stores drain as before.
* Checkpointing (``Cfg.recovery``, recovery unit chapter): a store of a hart with checkpointing
  active is held in its recovery unit until its interval commits, with the attributes decoded at
  its commit (write-back included), and then released into the store buffer, where it is
  handled as above (it updates the line or goes to the eviction buffer; never the memory port).
  A line therefore holds only stores of committed intervals; a rollback discards held stores and
  leaves the cache alone. A cache-block operation parks (a commit point), waits until the held
  stores before it are released and acknowledged, and its completion ends its interval.
* AXI exclusives to a write-back exclusive-capable segment: the line invalidation before the
  exclusive read and after an EXOKAY exclusive write is a flush (a dirty copy is written back and
  invalidated); it starts when the hart's stores in the store buffer are acknowledged (their
  updates done) and completes when the eviction buffer no longer holds the line, and the exclusive
  read issues only when every earlier store of the hart is acknowledged, the partial line writes
  of those that missed included (Cache maintenance), so the exclusive read sees the hart's earlier
  stores in memory.
* The line of an exclusive sequence is kept out of the cache: from the cycle after the LR, SC or AMO
  is written into its parked slot to the cycle after its last invalidation ends (the slot
  completes), and while the hart's reservation of the line is valid in the present epoch (between an
  LR and its SC), no MSHR is allocated for the line. A store to it (of any hart) is not
  write-allocated: its update misses and its bytes go to memory as a partial line write through the
  eviction buffer, where the subordinate's exclusive monitor sees them (write-through behaviour for
  that line). A load of any hart that misses it is not cached: it parks and reads memory on the
  ``unc`` port after commit and after its hart's stores, as an uncached load (a load of a line that
  the eviction buffer holds still waits for the write-back first). The prefetcher does not take it.
  The invalidation before the exclusive read starts only once the W stage sees the line kept out, so
  its stale marking drops every fill allocated before; a line present before the flush is served as
  usual until the flush (which writes a dirty copy back). So no copy of the line that may predate
  the exclusive write is cached when the flush after the write runs, and none is made dirty and
  written back over the write. A restart or epoch change that cancels the slot while its exclusive
  write is outstanding keeps the line out until the write's acknowledge arrives; the hart's next
  exclusive sequence starts its invalidation after it. Write-through segments are not affected.
* Invalidate-all and error recovery: see above; the EMU records are in section Errors.
* Bring-up (``Cfg.wb_dcache`` = 0): the segment bit reads 0, the tag word is the tag with its
  parity, ``STATUS_DC_CTRL`` bits 3, 4 and 8 read 0 and ignore writes, ``STATUS_DC_SCRUB`` is not
  assigned (a register-bus error), and the Zicbom encodings are illegal.

Context-queue pop
-----------------

A pop is a load (any size) of the word ``FastPageBase + FP_CTQ_POP``. In M it reads its hart's
``ctq_peek_i[h]``: ``word[0]`` and ``avail[0]``, or ``word[1]`` and ``avail[1]`` when the W
stage holds a pop of the same hart answered from the peek (that pop commits in this cycle; if it
is killed, the younger pop of the hart is killed as well, by the flush or the restart that kills
the older one). The selected word, its avail bit and ``dest`` are registered into the W register
(the peek reaches no W-stage decision without a flop). In W: ``dest`` = 0 answers FAULT cause 5;
an available word answers DONE with the aligned word, and when committed, ``ctq_pop_valid_o`` is
high with ``ctq_pop_hart_o`` in that cycle (combinational from ``lsu_commit_i``; at most one per
cycle, there is one W stage); otherwise the pop parks and issues on the fast-page bus after
commit, where it waits in its hart's own slot of the queue's responder until a word is
available; other harts' fast-page accesses go on. A hart's fast-page request is presented only
when the hart has no fast-page access outstanding, so the responder's ready
(low only while that hart's own pop waits) is high for every request the port presents, and the
port's one output register is never held by a waiting pop. A pop answered from the
peek does not wait for the hart's stores (it reads no memory). A change of the queue between the
pop's M and W cycles (an abort) is not seen by that pop. Status reads, heartbeat writes and
every other fast-page access keep the bus path.

Error injection
---------------

``inj_data_i`` and ``inj_tag_i`` (``idscp_pkg::inj_ctrl_t``) flip codeword bits of the next
write loaded into the arrays' write register: ``bit_a``, and ``bit_b`` when ``two`` is set; an
index past the codeword flips nothing. The control is sampled at the load of the write register;
``inj_*_done_o`` pulses (from the write register's flops) in the following cycle, in which the
RAM is written. While done is high an armed control is not taken again.

* Data array: the codeword is one (39,32) SECDED word, bits 0..31 data bits 0..31 and bits
  32..38 the check bits (``idscp_secded_39_32_enc`` order). The flipped word is word 0 of the line
  for a fill, and for a store update the first word of its doubleword that the store writes (the
  lower word when any of the lower four byte enables is set, else the upper word).
* Tag array: the codeword is the tag with its parity, bits 0..TagW-1 the tag (line address bits
  above the set index, TagW = 32 - 5 - log2(Sets)) and bit TagW the even parity bit. Only fills
  write the tag array.
* Tag array with ``Cfg.wb_dcache`` = 1: the codeword is the SECDED tag word, bits 0..TagW-1 the
  tag, bit TagW the dirty bit and bits TagW+1..TagW+7 the check bits 0..6 (bits 32..38 of the
  (39,32) codeword of ``{0, dirty, tag}``); TagW + 8 bits in all (27 in server-main, 30 in
  bring-up's geometry). Fills, store updates of write-back lines, cleans and the scrubber's
  rewrites write the tag array; the flip applies to the next of them.
* The 7-bit index of ``inj_ctrl_t`` (0..127) covers both codewords, check and parity bits
  included. Every word of a line is reached: word 0 by a fill, the other words by store updates
  (a store to the word).

Errors
------

``err_o`` (``src`` = ``ERR_SRC_DC``) carries, one per cycle from flops, in priority order:

========================================= ================= ========================================
event                                     severity          action
========================================= ================= ========================================
double-bit error in a data word           SEV_UNCORRECTED   way invalidated, load replayed as a miss
double-bit error found by a store update  SEV_UNCORRECTED   way invalidated (update dropped)
poisoned or error fill beat (first)       SEV_DEFERRED      line not allocated; loads fault
tag parity error (valid way)              SEV_CORRECTED     way invalidated, lookup is a miss
single-bit error in a data word           SEV_CORRECTED     corrected data delivered
exclusive access not granted (``src``     SEV_UNCORRECTED   the LR or AMO faults (section Exclusive
``ERR_SRC_AXI``)                                            accesses)
========================================= ================= ========================================

With ``Cfg.wb_dcache`` = 1 the same port carries these events as well (``hart`` 0: a line
belongs to no hart), as two more kinds below every other (the serialiser's kinds 5 and 6): an
uncorrected kind (a written-back word that was uncorrectable, or a dirty line lost with its
uncorrectable tag word) and a corrected kind (a written-back word corrected):

=============================================== ================= ==================================
event                                           severity          action
=============================================== ================= ==================================
uncorrectable word in a line written back       SEV_UNCORRECTED   beat sent with WUSER poison
(eviction buffer; one per entry)
uncorrectable tag word of a dirty line          SEV_UNCORRECTED   way invalidated, no write-back
(line operation or scrubber)
uncorrectable word of a clean line (scrubber)   SEV_UNCORRECTED   way invalidated
single-bit data error corrected by the          SEV_CORRECTED     corrected word written back
eviction buffer (one per entry)
single-bit word or tag word error corrected by  SEV_CORRECTED     way rewritten corrected
the scrubber; tag word of a clean way lost
=============================================== ================= ==================================

``addr`` is the doubleword of the word (data events) or the line address with the set index and
tag known (tag events; for an uncorrectable tag word the tag bits are 0); ``syndrome[6:0]`` the
SECDED syndrome. Each kind has one pending record; an event of a kind already pending is dropped
(counted by the EMU as overflow only when it reaches it). The eviction buffer and the store update
pipeline (line operations, scrubber) raise events of both kinds; when both raise one of a kind in
the same cycle, the eviction buffer's reaches the record first and the pipeline's is held and
follows in the first cycle without an eviction buffer event (``idscp_dc_wbev``; a further pipeline
event of the kind that arrives while one is held takes the register when the held one goes out in
that cycle, and is dropped when the held one stays behind another eviction buffer event).

The exclusive-access event (``Cfg.axi_exclusive`` = 1 only) is a record of the AXI manager's
source (``src = ERR_SRC_AXI``, AXI chapter, syndrome table): ``syndrome[2:0]`` 6 when an
exclusive read was answered OKAY, 7 when an AMO's exclusive write was answered OKAY at each of
its ``ExclAmoAttempts`` attempts; ``syndrome[3]`` 0 for cause 6 and 1 for cause 7,
``syndrome[6:4]`` = ``MEM_SRC_UNC``, other bits 0; ``hart`` and ``addr`` of the LR or AMO.

``syndrome[6:0]`` is the SECDED syndrome for data errors; ``addr`` the load address (fill: the
beat's doubleword; store update: the line address, ``hart`` the store's hart). Both double-bit
kinds share one record (a load's error wins in the same cycle). Each kind has one pending
record; an event of a kind already pending is dropped. Errors are logged whether or not the
load commits.

``err_upd_o`` (``ERR_SRC_DC``, ``SEV_CORRECTED``) reports a single-bit error that the store update
corrected while merging (the two words of the doubleword are decoded, merged and re-encoded): one
event, from a flop, in the cycle after the merge; ``hart`` the store's hart, ``addr`` the address
of the corrected word, ``syndrome[6:0]`` its syndrome. When both words have a single-bit error,
the lower word is reported. An update whose doubleword has a double-bit error reports on ``err_o``
instead (way invalidated). Store write errors are not logged
here (the AXI manager logs bus errors): they pulse ``bus_err_irq_o[h]`` for one cycle (unless the
entry's epoch is stale); the interrupt side latches it. ``fw_err_o`` (``ERR_SRC_FIREWALL``,
``SEV_UNCORRECTED``, hart, address) is raised in the cycle after a committed store, AMO or SC that
faults on the firewall (ITCM, private DTCM window), because such a store never reaches the TCM.
A firewall fault answered with commit = 0 (not taken) raises nothing.

Microarchitecture
=================

Module structure
----------------

``idscp_dc_top`` holds the cache arrays (``u_array``, ``idscp_dc_array``, with one read select
``idscp_dc_rd_sel`` per data RAM), the store buffer
(``u_sb``, ``idscp_dc_sb``), the store update (``u_stupd``, ``idscp_dc_stupd``), the parked slots
(``u_park``, ``idscp_dc_park``: the slots' state machines, FENCE.I, replay and completion
selection; their port output registers and response routing in ``idscp_dc_park_port``) and the
load-store pipeline (``u_lsu``, ``idscp_dc_lsu``).
``idscp_dc_lsu`` holds the stages and the units that serve them:

* ``idscp_dc_issue``: stage X (acceptance, ``lsu_req_ready_o``, the primary array port's grant to
  a replay or a store update lookup, the starvation guard, the read addresses and prefetch
  targets, the TCM load candidate, the hold of fills behind a store update) and the M register.
* ``idscp_dc_tcm_arb``: the TCM port's output register and arbiter.
* ``idscp_dc_mstage``: stage M, combinational (address decode in ``idscp_dc_decode``, the
  store hazards, the context-queue pop in ``idscp_dc_ctq_pop``, the data source select, the
  next-line check).
* ``idscp_dc_mshr``: the MSHRs with their fill buffers and the fill port, and the line-write
  register (``idscp_dc_lwr``).
* ``idscp_dc_wstage``: stage W (response, parking, MSHR allocation, prefetch in
  ``idscp_dc_prefetch``, store commit, context-queue pop).
* ``idscp_dc_rslot``: the response slot (the TCM data of a slot load in W + 1).
* ``idscp_dc_status``: the error events (serialised in ``idscp_dc_errlog``), the store update
  and firewall event ports, the bus error interrupts and ``idle_o``.
* ``idscp_dc_excl`` (in ``idscp_dc_park``, ``Cfg.axi_exclusive`` only): the exclusive
  sequences' per-slot state and per-hart reservations, with ``Cfg.wb_dcache`` the per-hart line
  kept out of the cache, and ``idscp_dc_xinv``, the line invalidation of the exclusive accesses.

Stages
------

* X: the arrays (``idscp_dc_array``) are split by set parity into an even and an odd bank; each
  bank has per way a tag RAM and a data RAM (``idscp_ram_1r1w``, Sets/2 rows, one read and one
  write port). A data RAM row is a whole line, eight (39,32) words, so that a fill is written in
  a single cycle. The primary lookup (the pipeline request; in cycles without one a replay of a
  parked load, then a store update lookup) reads tag and data of its bank; the next-line check
  reads the tags of the prefetch target, line + 1 or line + 5, both in the other bank (line + 1
  of an even set is in the same row of the odd bank, of an odd set in the next row of the even
  bank; line + 5 two rows further). Every lookup makes the check. Writes use the write ports
  (write stage below) and never wait for lookups. A TCM load is loaded into the TCM port's output
  register (``idscp_dc_tcm_arb``).
* M: address decode (``idscp_dc_decode``), tag compare with parity, way and word select (39 bits
  registered), fill-buffer lookup, store-buffer lookup and the same-hart store-in-W check; the
  next-line tag compare and the MSHR match of the prefetch target. A store update lookup ends
  here: the hit way's whole row goes to the store update. The TCM port presents the TCM loads
  loaded in X.
* W (``idscp_dc_wstage``): SECDED decode of the one word, data source select (cache, fill buffer,
  store buffer, or the fill beat arriving in the W cycle), alignment and extension, status; then
  MSHR match or allocation (demand miss, else prefetch, else the pending prefetch), slot write,
  store-buffer write on commit. A load that missed in M and whose doubleword arrives in its W
  cycle completes with that beat (DONE, FAULT for a poisoned or error beat), as a fill-buffer hit
  on an arriving beat does in M. A TCM load with the response slot whose read was accepted in M
  answers ``lsu_rsp_next_o``; its response arrives in W + 1 and is answered on ``lsu_rsp`` from
  the TCM response (alignment only). Any other TCM load parks here; its response (cycle W + 1 at
  the earliest) completes its slot.

Write stage
-----------

* One write register (index, way, tag with parity, row, fill or update) loaded in one cycle and
  written into the RAMs in the next: a store update row (first) or the line of the line-write
  register (victim way: an invalid way, else the round-robin way; a way with a fill write in
  flight counts as valid). RAM write address, data and enables come only from this register.
* A read of a row in its write cycle returns the old row. So a fill's valid bit is set one cycle
  after its RAM write (a lookup of the write cycle sees the old tag with the old valid bits), and
  the line-write register keeps the line for fill-buffer hits, secondary misses and next-line
  matches until the end of that cycle; a lookup of the write cycle therefore finds the line in
  the line-write register, a later one in the cache, and the line is never filled twice. A store
  update reports done one cycle after its row write: loads that read the old row still see the
  store-buffer entry and wait or forward.
* Store updates follow each other at one per cycle. An update reads its row before the writes
  of the (at most three) older updates still in merge, in the write register or in the cycle
  after it; their doublewords, as written (injected flips included), are forwarded into its
  captured row youngest first, and an older invalidation of its line makes it a miss. So a later
  update of a line or word always merges into the earlier one's result. A clear of the hit way by
  the arrays in the update's M cycle, which its read did not see (the double-bit error of a load
  looked up in the cycle before it, found in W in a clean line; an invalidate-all), makes it a
  miss as well: no update writes a row or sets the dirty bit of a way that is no longer valid (a
  store of a write-back segment then goes to the eviction buffer, Write-back segments). The same
  holds for every lookup of the store update pipeline (line operations, the exclusive accesses'
  invalidations).
* A store update does not look its line up while the write register holds a fill of that set,
  and fills to a set with a store update from its lookup request to its write are not taken
  into the write register, so the way it holds cannot be replaced and no fill overtakes it.
* An invalidate-all cancels the valid bit of a fill in the write register or in its valid-bit
  cycle, and no fill is taken into the write register in its cycle.

Fill path
---------

Cycles are counted from the allocation cycle A: the W cycle in which a demand miss or a prefetch
allocates a free MSHR entry (valid from A + 1) and pushes its index into the request FIFO.

* Entry choice: the lowest free entry, except that an entry through which a fill of the
  allocating hart in its current epoch received an error or poisoned beat is taken only when no
  other entry is free. The entry's index is its fill tag, so that fill's AXI ID was {D-cache,
  hart, epoch, index}; if its error was a response time-out, the AXI manager keeps that ID
  blocked until the late response or the retire command (AXI chapter), and a new fill with the
  same ID would wait at the fill port with every later fill of every hart behind it. The entry
  keeps this mark per hart (the epoch of the hart's last fill through it with an error beat),
  so that fills of other harts through the entry afterwards do not clear it; a good beat of a
  later fill of the same entry, hart and epoch does (the manager answered that ID). When every
  free entry is such an entry (one time-out per entry for that hart and epoch), the next fill of
  the hart does wait so, with the fills of the other harts behind it, until the late response
  arrives or firmware retires the table (a restart of the hart does not release it: the
  presented request keeps its epoch).

* Request: presented on ``fill_req`` from A + 1 (later only behind older requests still waiting
  for the port), held until accepted; no spacing between requests and no wait for a tag (the
  entry's index is its tag).
* Beats: written into the entry's fill buffer as they arrive, SECDED-encoded, in any order
  between fills and one per cycle; the beats already received and the beat arriving in a cycle
  serve the M-stage fill-buffer lookup, the beat arriving in a load's W cycle completes that load
  (it does not park), and each beat is broadcast to the parked slots (early restart).
* Last beat, in cycle F (the final beat of a shortened completion too): the entry frees at the
  end of F without writing when its line is bad (a poisoned or error beat, this one included)
  or stale (stale marking or invalidate-all before or in F). Otherwise the line moves into the
  line-write register at the end of F and the entry frees, when the register can take a line in
  F and no complete line waits for it in another entry. Otherwise the entry keeps the complete
  line (done) and waits: it serves hits and matches as before, and moves at the end of the first
  cycle in which the register can take a line (waiting entries before an arriving last beat,
  lowest index first), freeing then; a waiting line that turns stale frees without moving. A
  freed entry is free for the W stage of the next cycle.
* Entry life, allocation to free: with the register free and the request accepted at once, at
  20 cycles from the AR handshake to the first R beat (the AXI manager presents AR two cycles
  after accepting a request and delivers a beat two cycles after it arrives at the pins), the
  first beat is on ``fill_rsp`` in A + 25 and the last in F = A + 28 when the bursts do not
  interleave: the entry is valid in the 28 cycles A + 1 .. A + 28 and allocated again in A + 29
  at the earliest. A burst interrupted by other fills' beats ends later by the beats that
  interrupted it. Measured (``make test TESTS=top_stream``, its probe on the entries'
  allocations and frees): 28 cycles for each entry freed in the one-hart window; 28 to 38 cycles,
  mean 28.0, in the four-hart window. Before this revision an entry stayed valid until two cycles after its array
  write (31 cycles at the least), and its request waited for a free tag and for a four-cycle
  spacing between requests.
* Line-write register (``idscp_dc_lwr``): states hold (the line waits for its write:
  ``wr_valid`` to the write stage, which grants it when no store update row is written, no store
  update holds the set and no invalidate-all is in the cycle), write (the cycle in which the
  arrays' write register writes it) and show (the cycle after: its valid bit is set, and the
  lookup that read the old row in the write cycle is in M), then empty. Lookups find the line in
  all three states unless it is stale: the M-stage fill-buffer lookup (data of the addressed
  doubleword), the W-stage secondary-miss match (the line is complete: the load replays), and
  the next-line matches of the prefetcher in M and W. From the cycle after show on, lookups find
  the line in the cache. The register takes a new line in a cycle in which it is empty, in show,
  or in hold with its line dropped in that cycle; the line is loaded at the end of that cycle.
  It therefore holds a line at least three cycles, and last beats at least three cycles apart
  pass without a wait when no store update takes the write port in between.
* Back-pressure, not a second register: while the register is occupied a complete line waits
  in its MSHR entry (the fill port is never held; the beats go on at one per cycle), so an
  entry lives longer by its wait; at most three lines wait, one per other entry. Last beats less
  than three cycles apart need interleaved bursts (requests less than four cycles apart) or a
  long store-update hold of the set; a second register would cost about 340 flops for a wait of
  one or two cycles in those cases.

Hazards of the line-write register:

* Store acknowledge of the line while it waits (stale marking, registered, two cycles after the
  acknowledge arrives): a line in hold is dropped (the register empties at the end of the cycle
  without writing) unless the write stage grants it in that cycle; a line in write or show is
  not affected: its write precedes every lookup of the store update (a store update does not
  look up a set while the write register holds a fill of the set, and a fill is not granted
  while a store update of its set is between its lookup request and its write), so the update
  finds the line in the cache and merges the store. The same marking drops a line waiting in
  its MSHR, and a line whose last beat arrives in the marking's cycle (it does not move).
* A second fill's last beat while the register is occupied: the line waits in its entry
  (back-pressure, above).
* A load of the line between the entry's free and the line's visibility in the cache: served by
  the register (fill-buffer hit in M; a miss that reaches W after the free matches the register
  and replays; the prefetcher does not prefetch it again).
* Invalidate-all: fills still receiving beats turn stale (they free at their last beat), waiting
  lines free without moving, a line in hold is dropped (no fill is granted in the invalidate
  cycle), a line in write or show turns stale (no more hits; the arrays cancel its valid bit).
* Restart or epoch change of the hart that started the fill: the fill completes and is written
  through the register as any other (lookups of other harts in that set see the old line or the
  new one, never a partial line: a line is written in one cycle); the hart's cancelled slot does
  not take the beat broadcast.
* Poisoned or error beat: the line never enters the register (never installed); its entry frees
  at the last beat; fill-buffer hits on a poisoned doubleword before that answer FAULT, later
  loads miss and refill.

Clock gating
------------

With ``Cfg.clock_gating`` (server-main; off in bring-up, where no gate and no enable logic
exists) the fill buffer of each MSHR entry i sits behind its own gate of the common cell
``idscp_clock_gate`` in ``idscp_dc_mshr`` (``g_entry[i].g_cg.u_cg``, gated clock
``g_entry[i].clk_fb``); ``test_en_i`` (the top level's scan-test input) forces the gates open.

* Gated flops: the entry's line data as received, SECDED-encoded (``code_q[i]``, 4 x 78 bits).
  The entry's control (valid, done, bad, stale, sent, beat counter, per-beat valid and bad
  bits) and its address, hart, epoch and critical-doubleword registers (written at the
  allocation, when the entry is not yet valid) stay on ``clk_i``, as do the line-write register
  and the rest of the load-store unit.
* Enable ``fb_cg_en[i]``: the entry is valid and its line is not complete (``valid_q[i]`` and not
  ``done_q[i]``), one AND after flops. A beat is taken only by an entry that is valid, has sent
  its request and does not hold a complete line (assertion ``a_rsp_owner``), so the enable is a
  superset of every write of the buffer.
* The gate is closed while the entry is free (its fill buffer is empty) and while it holds a
  complete line that waits for the line-write register (read without a clock).
* Wake-up: an allocation in the W cycle A makes the entry valid from A + 1; the gate lets every
  edge through from the one that ends A + 1. The entry's request leaves in A + 1 at the
  earliest and its first beat arrives in a later cycle, so every beat is clocked: zero cycles
  of wake-up, and the fill path's figures (request from A + 1, the entry's life, early restart,
  fill-buffer hits in M) are unchanged.
* Reset: the fill buffers have no reset; an entry's buffer is read only for beats it has
  received. With no reset flop behind them, the gates need no edge in reset and have no reset
  term.
* Assertion (``a_fb_gate_complete``): no beat arrives for an entry whose enable is low, that is,
  the buffer's next state equals its present state while its gate is closed.

Run with the gates (server-main), the assertion active: the D-cache bench's tests (``make test
TESTS="dc dc_..."``, every ``dc_*`` test) and ``top_stream`` pass (the streaming figure is
unchanged), and the cover property ``c_fb_gate_wake`` records gates that close and open again.
The test plan's ``top_cg_fb`` measures the closed gates, the wake-up and the entry's life
(section Clock gating).

Structures
----------

* Valid bits are flops (reset and invalidate-all in one cycle); tag parity covers the tag bits.
* MSHRs (``idscp_dc_mshr``, ``Cfg.mshrs``: 4 in server-main, 2 in bring-up): line address,
  hart, epoch, critical doubleword, beat counter, per-beat valid and bad bits, the line already
  SECDED-encoded (encoded on arrival), stale bit, a done bit (complete line waiting for the
  line-write register); the entry's index is its fill tag. Fill requests leave in allocation
  order through a FIFO of entry indices (see ``fill_req``). Life of an entry, the fill path and
  its hazards: see Fill path below.
* Line-write register (``idscp_dc_lwr``, inside ``idscp_dc_mshr``): one complete line, already
  SECDED-encoded (eight (39,32) words), its line address, a state (hold, write, show) and a stale
  bit; it offers the line to the write stage and serves lookups as a fill buffer until the line
  is visible in the cache (Fill path).
* Context-queue pop (``idscp_dc_ctq_pop``): the M-stage peek read of a pop (see Context-queue
  pop).
* Parked slots (``idscp_dc_park``): one per hart; states replay, need-MSHR, wait-store-buffer,
  wait-fill (beat broadcast captured with alignment), wait-TCM (a TCM load issued from X), issue
  and wait-response per port, FENCE, FENCE.I, done. A slot issues when its request is loaded
  (fixed priority over harts) into the port's output register, which presents it from flops until
  accepted, independent of the slot (AMO, LR and SC then pass the TCM port's output register).
  Completions are chosen round-robin into a registered ``lsu_cpl``. With ``Cfg.axi_exclusive``
  the state line-invalidation (``SLOT_XINV``) and, in ``idscp_dc_excl``, per slot the
  write-phase flag, the AMO's
  attempt counter (4 bits) and the invalidation-taken flag; per hart the reservation (valid,
  word address, epoch) and the most-recent-LR flag. The word of an exclusive write is formed from
  flops when the request is loaded into the port register (the SC operand, or ``amo_apply`` of
  the old word kept in the slot and the operand: one adder between the slot's flops and the
  port register).
* Line invalidation (``idscp_dc_xinv``, ``Cfg.axi_exclusive`` only): one sequencer for all
  harts (idle, mark, lookup, wait), the owner hart and the line; lowest requesting hart first.
  Its stale marking enters the fill path's marking port in a cycle in which the store buffer
  drives none (``idscp_dc_top`` merges the two), its lookup enters the store update pipeline.
* TCM port (``idscp_dc_tcm_arb``): one output register for X loads, store-buffer writes and the
  slots' atomics; an X load only while no X load of its hart is in flight (one flag per hart); a
  FIFO of the harts of the X loads in flight routes their tag-7 responses.
* Store buffer (``idscp_dc_sb``): circular, head (retire), issue pointer, tail; per-entry
  valid/issued/update-pending/acknowledged bits; merge, forwarding and acknowledge matching by
  parallel compares over the entries (the write acknowledge from a register). Per entry a
  dependency vector, written with the entry (the same doubleword compare as the merge), names
  the older unacknowledged external entries to its doubleword; the entry issues when its vector
  is clear (bits clear at the acknowledges).
* Prefetcher (``idscp_dc_prefetch``): every cacheable demand load (pipeline or replay) of line L
  in W triggers a target line in the same 256 MB segment (the segment table's unit; a target in
  the next 4 KB page is taken, a line burst never crosses a page): L + 5 (far) when the load reads
  an odd word and, in X, the MSHRs allowed far prefetches for its hart; else L + 1 (near). Both
  distances are odd, so the target's tags are in the other bank. Far prefetches are allowed for
  hart h when an MSHR is free and no MSHR is in use by another hart: a single stream may use all
  four entries and keeps up to five lines ahead of its loads (an entry lives 28 cycles, a hart
  alone loads a line in 8 cycles at best, so its fills need 3.5 entries on average and must be
  requested more than three lines ahead); several streams share the MSHRs one line ahead each
  (a hart loading a word every fourth cycle takes 32 cycles for a line, more than an entry's
  life, so each stream holds about one entry). The prefetch allocates an MSHR (critical
  doubleword 0) when the load's check found the target neither cached (a tag with bad parity
  counts as present) nor in an MSHR or the line-write register (in M and again in W), the room
  rule above holds again in W, the W request does not allocate in the same cycle, no parked
  load waits for an MSHR or replays, and no MSHR was allocated in the three cycles before:
  prefetch requests stay a burst's four beats apart, so that a prefetched line's burst does not
  interleave with the fill before it (an interleaved burst ends later by the other's beats and
  keeps its entry longer). A demand miss allocates at once; one that finds every entry taken
  (a single stream's prefetches may hold all four) waits for the next free entry, at the latest
  the next last beat of those fills, and no prefetch allocates while it waits. No probe cycles
  and no per-hart stream state.
* Pending prefetch (in ``idscp_dc_prefetch``): one register (line, hart, distance, a 4-bit age)
  for a checked target that could not allocate in its trigger's W cycle (no room, the spacing, a
  waiting demand miss); not the target of a demand miss that allocates (its hart waits for the
  miss's data, and a prefetch between the fills of one hart's misses would change their
  victims). It is loaded only while it is empty (or frees in that cycle), and allocates in the
  first later cycle in which the rules above hold for it (room from its own hart and distance),
  neither a demand miss, a write-allocate nor a trigger allocates, the eviction buffer does not
  hold its line (a store written around as a partial line write passes the eviction buffer
  without its line being cached) and no exclusive sequence keeps its line out of the cache (any
  sequence's line, whatever the segment); its fill carries its hart and that hart's current
  epoch. So a
  stream's next line is requested when an entry frees or the spacing ends, not at the stream's
  next load after it. It is dropped when it allocates, when any allocation takes its line, after
  16 cycles, in an invalidate-all cycle, and while prefetching or the cache is off. No line is
  filled twice: the target was neither cached nor in flight when its trigger checked it, and it
  can enter the cache only through an allocation, which drops the register.
* Store update (``idscp_dc_stupd``): a pipeline X (lookup of the oldest store-buffer entry
  acknowledged OKAY, cacheable and not taken, on the primary port), M (row captured with the
  forwarded doublewords), G (the doubleword corrected, bytes inserted, re-encoded, loaded into
  the write register for the hit way; a double-bit error invalidates the way instead, a miss does
  nothing), W (row write) and D (done), one entry per stage; two registers keep the last
  updates' doublewords for forwarding. A line invalidation of an exclusive access is a lookup
  of the same pipeline (priority over the store-buffer entry, no bytes): in G a hit invalidates
  the way without an error event; it is forwarded to younger updates as an invalidation.
* Back-pressure: ``lsu_req_ready_o`` = free store-buffer entries > stores in M and W, and not
  forced low by the starvation guard of replays and store update lookups.

Write-back structures
---------------------

With ``Cfg.wb_dcache`` = 1 (none of it exists otherwise):

* Arrays (``idscp_dc_array``): dirty flops beside the valid flops; the tag RAM word is the SECDED
  tag word (TagW + 8 bits, section Write-back segments); a tag-word write beside the data write
  of the write register (fill: dirty 0; store update of a write-back line: dirty 1; clean:
  dirty 0, no data write; scrubber rewrite: the corrected tag with the dirty bit). In M the tag
  compare uses the stored tag bits and a syndrome check runs in parallel (a non-zero syndrome is the
  tag error of the lookup); the hit way's dirty bit goes with the row to the store update.
* Store buffer (``idscp_dc_sb``): a write-back bit per entry; a write-back entry at the issue
  pointer moves to the update wait without a port request. The store update reports per entry
  done (hit, or taken by the eviction buffer) or retry (eviction buffer full).
* Store update pipeline (``idscp_dc_stupd``): besides store updates and the exclusive accesses'
  line invalidations it carries the line operations, one kind per lookup: write-back of a way
  (victim, tag error, clean-all, flush-all: set and way given), the cache-block operations (line
  given: clean, flush, inval) and the scrubber's check of a way. A line operation enters only
  when the pipeline is empty and no lookup follows it until it is done, so that no forwarding
  between updates and line operations is needed. In G a way to be written back is pushed into
  the eviction buffer with its tag word, and cleared (clean) or invalidated (flush).
* Eviction buffer (``idscp_dc_evb``): ``EvbEntries`` entries (line address, encoded line, strobes,
  state, the hart of a store's bytes), a push port from the store update's G stage (the line address
  already corrected from the tag word there), the line match for the MSHR allocation (demand,
  prefetch, write-allocate) and for the cache-block operations, the data decoders of the outgoing
  beat (two (39,32) decoders, into a beat register that drives the port), and the merge of its
  write-back requests with the MSHRs' fill requests onto the ``fill_req`` port (a presented request
  stays selected until accepted; fills first otherwise; the four beats of a burst in consecutive
  handshakes).
* Maintenance walk (``idscp_dc_maint``): the clean-all / flush-all walk over sets and ways (a way
  without an operation in one cycle; for clean-all a dirty way, for flush-all every valid way,
  through the store update pipeline) and its busy output.
* Line operation requesters (``idscp_dc_lop_arb``): fixed priority, the fill's dirty victim, the
  arrays' eviction request, the cache-block operations (``idscp_dc_cbo`` in ``idscp_dc_park``,
  one at a time for all harts), the walk, the scrubber (``idscp_dc_scrub``: interval counter and
  position); the requester that a line operation belongs to receives its done.
* Write-back waits in the parked slots: per hart a mask of the eviction buffer entries held when
  the request parked, cleared as they free, and the eviction buffer's per-hart flag of entries
  that hold bytes of the hart's stores.
* Lines kept out of the cache (``idscp_dc_excl``, with ``Cfg.wb_dcache`` and
  ``Cfg.axi_exclusive``): per hart a valid flop, the line (27 flops) and a flag of a cancelled
  slot's outstanding exclusive write, registered from the slot write, the slot state and the
  reservation; the W stage compares the W line and the prefetch target with the N lines (beside the
  eviction buffer's line compares) and does not allocate a match.
* Error events (``idscp_dc_wbev``, two instances): the eviction buffer's and the store update
  pipeline's events of the uncorrected and of the corrected kind, with a one-entry hold for the
  pipeline's event.

Timing notes
------------

* X: adder output to the RAM read addresses (set index) and to the TCM port's output register (a
  11-bit compare for the TCM window, the arbitration and a 3:1 payload multiplexer). The tag
  read rows are formed for the pipeline request and for the internal user apart (bank select,
  and for the next-line row (log2(Sets) - 1)-bit increments by 1, 2 and 3 in parallel, selected by
  address bits 5 and 2 and a per-hart far-prefetch flag from the MSHR flops); the acceptance of
  the pipeline request (as late as its address) selects between them last.
* RAM address and enable pins: each data RAM (five macro tiles in server-main) has its own read
  select (``idscp_dc_rd_sel``: the row and the enable of the pipeline request or of the internal
  user, selected by the acceptance), which synthesis keeps as a hierarchy of its own, and its own
  register copy of the write row, loaded with the write register; each tag RAM has its own
  write-row copy too. So a cell drives the address or enable pins of one RAM's tiles only
  (identical copies merged would put one cell on the pins of all 20 tiles and on the tag RAMs'
  read rows, about 700 ps before placement).
* M: RAM output, tag compare (19 bits), way and word multiplexers (bank 2:1, 16:1 + 2:1) into
  flops; decode and store-buffer compares run from flops in parallel. The prefetch target (27-bit
  add of 1 or 5) is computed from the M flops in parallel with the RAM access; its tag compare and
  the MSHR compares end in a flop. The fill-buffer hit on an arriving beat: the response's tag
  (from the AXI manager's response register) is the MSHR index; it selects the entry's critical
  doubleword and beat count (2-bit add) for the compare with the load's doubleword, beside the
  line compares from flops (the entries' and the line-write register's); then a 2:1 multiplexer
  of the 64 data bits before the source multiplexer into the W register. The same index drives
  the beat broadcast to the parked slots and the fill-buffer write. In W, whether the load's
  doubleword is the matched entry's next beat (critical doubleword plus beat count, compared with
  the W doubleword) comes from flops and the W-stage match; the response adds only its valid, its
  tag compared with the match index (2 bits) and its bad flag. The beat's data has an aligner of
  its own beside the W register's, and the completion selects between the two aligned words (a
  2:1 multiplexer of 32 bits before the status gating of ``lsu_rsp_o``); the completion
  overrides the status after the class decode, so the MSHR allocation and the slot state do not
  depend on the fill response.
* Pending prefetch: its allocation condition, line and hart come from its own flops and the
  allocation terms of the cycle (demand, trigger, room, spacing); its hart selects the allocating
  hart and epoch of the MSHR's free-entry choice (a 2:1 multiplexer before it).
* Fill path into the arrays: the line-write register is loaded from the fill response register
  (two SECDED encoders, the doubleword select, a 2:1 multiplexer per doubleword against the
  entry's encoded line) and from the entries' encoded lines (a 4:1 multiplexer); its move
  decision uses the last-beat flag, the entry's bad and stale bits and the registered stale
  marking's 27-bit line compare. The arrays' write register loads the line from the line-write
  register's flops, so a beat passes two register stages (line-write register, write register)
  before the RAM write.
* Writes: RAM write ports from the write register only. Store update: SECDED decode, byte merge
  and encode of one doubleword run from the held row (flops) into the write register and, for
  forwarding, into the next update's row register (a 2:1 multiplexer after the RAM output and
  the line compares from flops). The store update's push as the W-stage allocation holds see it
  (``push_may_o``, ``push_line_o``, ``push_set_o`` of ``idscp_dc_stupd``) is a few gates from
  the G-stage flops; its compares with the W line, the prefetch target and the pending line run
  beside those of the eviction buffer's entries. The eviction buffer's own push, the stale
  marking and the row and tag word written still pass the G-stage decoders (about 1 ns), into
  the eviction buffer, the arrays' write stage and the MSHRs, not into the W-stage decision.
* Response slot: ``lsu_rsp_next_o`` is a flop output (the W register and the M-stage accept of
  the TCM port, registered); the second response's data passes the TCM response (from the TCM's
  flops) and the aligner only.
* Ports: every request port from flops; the TCM port's ready only enables its output register,
  the store buffer's issue and the slot's issue. The write acknowledge of the store buffer is
  registered, then matched (oldest issued entry with the same hart, epoch and tag); the stale
  marking of the MSHRs is registered once more.
* W: SECDED decode (about 0.6 ns), a 3:1 source multiplexer and the aligner drive ``lsu_rsp_o``
  (the arriving beat's aligned word selected after the aligner); the status of a load completed by
  the arriving beat comes from the response's tag compare beside the decode. The pipeline should register it
  before using it further.
* The MSHR allocation, store-buffer merge and slot write in W depend on ``lsu_commit_i`` (late
  in the cycle from the pipeline's trap logic): only enables of flops.
* Context-queue pop: ``ctq_peek_i`` (combinational from the queue's voters) passes a hart
  multiplexer and a word[0] / word[1] multiplexer (selected by W flops) into the W register; the
  W status of a pop uses only the registered copy. ``ctq_pop_valid_o`` is the W register's pop
  flag and ``lsu_commit_i``: a late output into the queue's state enables (the peek interface's
  definition pops in W); it is the path to watch in the complex.
* Error injection: the flip masks come from the injection controls (flops of the injection
  register) and are XORed into the write register's inputs; the done outputs are flops.

Status (what was run)
=====================

This revision adds the MSHRs' per-hart marks of suspect AXI IDs (section Fill path, entry
choice) to the revision below: ``top_axi_xtab`` in bring-up and the server-main runs of
``dc``, ``dc_errors``, ``dc_stream``, ``dc_restart`` and ``dc_inject`` pass (seed 1;
``top_axi_xtab`` in bring-up failed on the revision before, not finished after 800,001 cycles: a
prefetch took an entry with its hart's blocked AXI ID after another hart's fill had cleared the
entry's single mark); the whole suite runs in ``.ci/run``.
Not synthesized with the marks.

The revision of the allocation holds, 725c4f4 (the W-stage allocation holds see the store
update's push from its G-stage flops; Verilator 5.052 with assertions, seed 1):

* Synthesis (``make synth SYNTH_TOP=idscp_dc_top SYNTH_CORES=2``, ASAP7, slow corner, unit
  constraints with inputs and outputs at 30 % of the 2500 ps period): no failing endpoint; worst
  slack 332.13 ps (``fill_rsp_i`` tag bit into ``lsu_rsp_o``, the path named below, its logic
  unchanged), worst register-to-register slack 592.34 ps (from the line-write register's line
  through the arrays, the store update and the issue into the exclusive state of the parked
  slots, logic unchanged); 191,423 cells, 30,979.5 um2, 27,940 registers. From the
  store update's registers (an OpenSTA query of the same netlist through the flow's ``run``
  target: every register of ``u_stupd`` to every register of ``u_lsu`` and ``u_park``): worst
  slack 701.25 ps into the LSU (the G-stage doubleword address through the doubleword's decoders
  and the row write into the arrays' write acceptance and the MSHR state), 975.89 ps into the
  parked slots. The previous revision, measured the same way beside it: worst slack 262.52 ps,
  register to register 305.58 ps (same start and end points), 193,756 cells, 31,247.1 um2; from
  the store update's registers 317.48 ps into the LSU (``g_row_q`` through the G-stage
  decoders, the push, the eviction-buffer hold and the W-stage allocation into the MSHR line
  registers) and 426.40 ps into the parked slots. The two paths whose logic is unchanged moved
  by 70 ps and 287 ps: synthesis maps the changed netlist differently (not traced). The complex
  (``make synth``, where this path had 231.58 ps) was not run again.
* Tests (``make test TESTS="dc dc_stupd dc_order dc_stream dc_lwr dc_wb_sb dc_wb_random
  dc_wb_race dc_wb_stfill dc_interleave dc_fence dc_wb_scrub dc_victim dc_victim_pace
  dc_wb_evict dc_wb_cmd dc_wb_ecc dc_wb_cbo dc_wb_alloc top_stream top_excl top_ipc4
  top_rand_mt top_wb_mt top_wb_cbo top_wb_dbg top_wb_excl top_wb_excl_ord top_wb_excl_st
  top_wb_fence"``, each in its configurations; ``top_excl`` selects the 14 ``top_excl_*``
  tests): 52 runs, 52 pass, 0 fail. The two new assertions of the store update (every push
  covered by the push from flops; equal to it outside the way operations) are in the
  write-back configuration (server-main) only and held in its runs. Not measured: how often a
  way operation's set-wide hold made a miss wait in these runs (no counter).
* Streaming (``top_stream``): unchanged, four harts 3.995 bytes per cycle (16,328 bytes, 5 stall
  cycles in the 4,087-cycle window), one hart 49 stall cycles in 1,073, three harts 388 in
  3,453.
* ``make lint`` and ``make elab``: pass (every top, both configurations).

Previous revision (the W-stage beat completion from flops and the response tag; Verilator 5.052
with assertions, seed 1):

* Synthesis (``make synth SYNTH_TOP=idscp_dc_top SYNTH_CORES=2``, ASAP7, slow corner, unit
  constraints with inputs and outputs at 30 % of the 2500 ps period): no failing endpoint; worst
  slack 262.52 ps, on the new path (``fill_rsp_i`` tag bit, its compare with the W-stage match
  index, the completion's status override and the ``lsu_rsp_o`` data gating, 737 ps of logic
  between the two port budgets), worst register-to-register slack 305.58 ps; 193,756 cells,
  31,247.1 um2, 27,940 registers. The previous revision, measured the same way beside it: worst
  slack -194.90 ps (33 failing outputs: ``fill_rsp_i`` through the beat's doubleword, 2-bit add
  and compare, the data multiplexer and the aligner into ``lsu_rsp_o``), and 130.29 ps from
  ``fill_rsp_i`` through the same compare and the W-stage allocation into the MSHR line
  registers; worst register-to-register slack 304.94 ps; 191,389 cells.
* Streaming: unchanged (the completion's behaviour is the same; Known limitations).
* Trace of the 5 stall cycles (``+stream_dctrace`` of ``top_stream``: per cycle the X request,
  the W response, MSHR allocations and frees, fill requests and beats, the pending prefetch; and
  the retired loads): Known limitations.

Previous revision (the W-stage completion from an arriving beat and the pending prefetch; Verilator
5.052 with assertions, seed 1):

* Streaming (``make test TESTS=top_stream``): four harts, straight-line word loads (the
  performance-targets figure) 3.995 bytes per cycle, 16,328 bytes and 5 stall cycles in the
  4,087-cycle window (before: 3.98, 19 stall cycles in 4,094; target 4: missed, Known
  limitations); one hart 3.82 (49 stall cycles in 1,073; before 3.61, 112 in 1,136); three
  harts 3.55 (388 in 3,453; before 391 in 3,450) and 3.35 while hart 4 makes uncached loads and
  I-cache refills (3.26); unrolled loop four harts 3.74 (8,752 cycles; before 3.75 in 8,744: the
  last hart's last load 8 cycles later), one hart 3.41 (3.33), three harts 3.34 (3.38), three
  harts beside the traffic 3.27 (3.19). Entry lives unchanged: 28 cycles in the one-hart window,
  28 to 38 (mean 28.0, 512 entries) in the four-hart window.
* Trace of the 19 stall cycles before (a probe on the retire port, the pipeline's issue, the
  parked slots and the MSHRs; not kept): all in the window's first 216 cycles. 12 were loads
  that parked in W 1 to 9 cycles before their doubleword arrived: the four cold streams' second
  lines were requested 2 to 8 cycles after an entry freed (a prefetch waited for its stream's
  next load, behind the spacing, and a load replaying for a beat kept prefetches back as a
  waiting miss does), and the harts that went on while others were parked then reached their
  next lines early. 3 were a younger load of a hart issued before its load parked (killed). 4
  were the starvation guard for replays, two cycles each: a load whose doubleword arrived in its
  own W cycle parked to replay, and the replay took the array port from the pipeline (one cycle
  with ``lsu_req_ready_o`` low: the X request replayed and D held). A parked hart's refetched
  instructions arrive 8 cycles after its park, and the count is sensitive to that time (it was 8
  stall cycles before the compute front end's residue register).
* The same design with the pending register also taking a demand miss's own target measured 3
  stall cycles (one hart 3.84), but then ``top_wb_fence`` failed: the prefetch between a hart's
  demand fills changed their victims (the round-robin way is the cache's), and three of the
  test's eight dirty lines stayed cached past its FENCE. Letting an entry be allocated again in
  the cycle of its last beat on top of that measured 1 stall cycle, with the three-hart
  unrolled-loop figure at 3.35 and the fill response in the allocation's path. Neither is kept.
* Unit tests ``make test TESTS="dc dc_ctq dc_errors dc_fence dc_flush dc_inject dc_interleave
  dc_lwr dc_order dc_restart dc_stream dc_stupd dc_victim dc_victim_pace dc_wb_alloc dc_wb_cbo
  dc_wb_cmd dc_wb_ecc dc_wb_evict dc_wb_random dc_wb_sb dc_wb_scrub dc_wb_stfill"`` (every
  configuration they have), and ``dc_wb_race``: pass; ``dc_stream`` prints 3.95 bytes per cycle
  with four harts and 3.54 with one (before 3.94 and 3.35). Top-level ``top_stream``,
  ``top_ipc`` (IPC 0.767 from the cache, 0.624 from the DTCM), ``top_ipc4`` (1.000, 0.811),
  ``top_ipc_clmul``, ``top_crc_ext`` (57,041 compute records, at most four AXI transactions
  outstanding), ``top_rand_mt``, ``top_rand_mt_dcoff``, ``top_rand_cmp``, ``top_rand_cc``,
  ``top_cg_rand``, ``top_reset``, ``top_errors``, ``top_buserr``, ``top_lrsc``, ``top_seg_fw``,
  ``top_intc`` (each in both configurations), ``top_boot``, ``top_rcv_wb``, ``top_wb_cbo``,
  ``top_wb_dbg``, ``top_wb_excl``, ``top_wb_excl_ord``, ``top_wb_excl_st``, ``top_wb_fence``,
  ``top_wb_mt``, ``top_hpm_count``, ``top_hpm_count4``, ``top_cg_fb``, ``top_excl_cache``:
  pass. ``top_errors`` (server-main) first failed in the interrupt controller's synchronizer
  assertion: the interrupt agent's random mode let a level overlap a later request of its line,
  two changes of the line within a cycle, the first in a clock edge's time step, and the changed
  unit timing moved the bench's random draws onto such a pair; the agent now keeps a line quiet
  for 6 ns after each request (its only user of the random mode is ``top_errors``).
* ``make lint`` and ``make elab`` (every top, both configurations): pass.
* Not run: synthesis (``make synth``) of the new paths (the W-stage beat compare beside the
  SECDED decode into the status and a 2:1 data multiplexer; the pending register's allocation
  from its flops and the cycle's allocation terms, its hart before the free-entry choice).

Previous revision (write-back segments: SECDED tag word and dirty bits, store updates of write-back
lines with write-allocate, eviction buffer and write-back bursts with WUSER poison, line
operations, Zicbom, clean-all and flush-all, scrubber; ``Cfg.wb_dcache`` on in server-main,
off in bring-up; with the recovery unit's held stores and the performance monitors' taps;
Verilator 5.052 with assertions, seed 1):

* Write-back tests (test plan, Write-back D-cache): the five ``top_wb_*`` top-level tests pass
  with checkpointing on (every store held and released before it reaches the cache);
  ``top_wb_mt`` (four harts, dirty victims on every pass, a flush-all at the end) saw 4,170
  write-back bursts, ``top_wb_cbo`` runs every cache-block operation against the reference
  model and Spike (``--isa`` with ``zicbom``, ``--blocksz=32``). ``top_rcv_wb`` (rollbacks of
  four harts whose data is in a write-back segment) and ``top_rcv_seq`` (the cache-block
  operations as commit points) pass. The nine ``dc_wb_*`` unit tests pass (``dc_wb_cmd`` after
  a correction of the bench's acknowledge sampling: test plan, Write-back D-cache, results).
* Existing tests on this revision: every other ``dc_*`` test (``make test TESTS="dc dc_ctq
  dc_errors dc_fence dc_flush dc_inject dc_interleave dc_lwr dc_order dc_restart dc_stream
  dc_stupd dc_victim dc_victim_pace"``, both configurations where the test has them),
  ``rb_status`` (both), ``top_stream`` (streaming unchanged: 3.98 bytes per cycle, 19 stall
  cycles in the 4,094-cycle window, one hart 112 stall cycles in 1,136), ``top_ipc4`` (1.000
  from cache, 0.811 from the DTCM), ``top_rand_mt`` and ``top_rand_cmp`` (both), ``top_emu``,
  ``top_cc_fence`` (both), every ``top_rcv_*``, ``top_hpm_*`` and ``top_excl_*`` test (each in
  its configurations): pass. ``top_seu_array`` (the fault-injection sample of the arrays)
  passes; its programs use no write-back segment and leave the scrubber off, so none of its
  upsets reaches the write-back checks.
* ``make lint`` and ``make elab`` pass (both configurations, every top).
* The bring-up netlist (Yosys ``synth -noabc`` of ``idscp_top_bringup_min``, measured before the
  write-back revision's last corrections, all of which are generated on ``Cfg.wb_dcache``) had
  the same flops of every kind as before the feature and seven generic gates more (481,054
  cells against 481,047: six OR, one AND; not traced, no equivalence check), and one output bit
  more (WUSER, constant 0); not measured again on this revision.
* Not run: synthesis with timing (``make synth``), ``make coverage``.

Previous revision (exclusive accesses of LR.W, SC.W and AMOs to exclusive-capable segments; no
cycle of any other access changes; Verilator 5.052 with assertions, seed 1):

* Unit tests ``make test TESTS="dc dc_ctq dc_errors dc_fence dc_flush dc_inject dc_interleave
  dc_lwr dc_order dc_restart dc_stream dc_stupd dc_victim"``: 25 of 25 pass (every
  configuration they have). Top-level ``top_boot top_lrsc top_lrsc_race top_crc_ext
  top_axi_xtab top_buserr top_seg_fw``: 13 of 13 pass (both configurations; ``top_boot`` has
  server-main only).
* The top-level tests of the exclusive accesses (``top_excl_cache``, ``top_excl_compete``,
  ``top_excl_count``, ``top_excl_err``, ``top_excl_never``, ``top_excl_noattr``,
  ``top_excl_restart``, ``top_excl_restart_mt``): 9 of 9 pass (``top_excl_noattr`` in both
  configurations, the others in server-main). They exercise the exclusive sequences, the line
  invalidation, the reservation rules (among them an SC to the DTCM after an exclusive LR, and
  the SC to the LR's word after it), the events and the new assertions. Not exercised: the
  response time-out of an exclusive access, a restart placed between an AMO's read and its
  write, and an SC to the DTCM after an SC to an exclusive-capable segment.
* ``make lint.idscp_dc_top`` and ``make elab.idscp_dc_top`` pass, and the changed files pass
  ``verible-verilog-format --verify``; ``make lint`` and ``make elab`` of every top were not
  run for this revision.
* bringup-min (``Cfg.axi_exclusive`` = 0): a Yosys synthesis without ABC of ``idscp_dc_top`` in
  that configuration has the same flops of every kind as before the feature, and 56,633 generic
  gates against 56,630 (three OR gates more, not traced to a source line; no equivalence check
  was run); only the ports of the new fields (``resv_clear_i`` and the struct bits) are added.
  Measured before the reservation rule of SCs to the DTCM was added; that logic is inside
  ``idscp_dc_excl``, which this configuration does not instantiate.
* Not run: synthesis with timing (``make synth``) of the new paths; ``make coverage``.

Previous revision (one read select and one write-row register per RAM of the arrays; no change
of any cycle):

* Synthesis (``make synth SYNTH_TOP=idscp_dc_top``, ASAP7, slow corner, unit constraints with inputs
  and outputs at 30 % of the 2500 ps period): no failing endpoint; worst slack 602.10 ps (input
  ``fw_window_i`` through the M-stage address decode into the W register's data), worst
  register-to-register slack 657.82 ps (the store buffer's head pointer through the store update
  lookup request, the X-stage issue logic and the parked slots' port logic into a slot's state);
  119,615 cells, 21,461.2 um2, 17,781 registers. The same target on the previous revision
  (measured again beside this one): worst slack 106.99 ps (``lsu_req_valid_i`` through the
  acceptance and the shared read-row cell, 713 ps with 31 pins, into a tag RAM's read data),
  worst register-to-register slack 227.23 ps (the store buffer's head pointer through the same
  cell), 118,376 cells, 21,381.6 um2, 17,730 registers.
* RAM pins (the synthesized netlist of the same run, counted per net in OpenROAD): each of the
  64 nets that drive a macro address or enable pin drives at most 6 pins (the five tiles of one
  data RAM and one flop or load-enable multiplexer beside them); before, one cell drove up to 31
  read-address pins and one write-index flop 56 pins.
* Unit tests ``make test TESTS="dc dc_ctq dc_errors dc_fence dc_flush dc_inject dc_interleave
  dc_lwr dc_order dc_restart dc_stream dc_stupd dc_victim"``: 25 of 25 pass (every configuration
  they have). Top-level ``top_stream top_ipc top_ipc4 top_rand_cmp top_rand_mt top_rand_mt_dcoff
  top_lrsc top_lrsc_race top_errors top_seg_fw``: 17 of 17 pass (every configuration they have);
  streaming (``top_stream``, four harts, straight-line) 3.98 bytes per cycle, 19 stall cycles in
  the 4,094-cycle window (unchanged; target 4), one hart 3.61; ``top_ipc`` IPC 1-hart 0.767
  (cache) and 0.518 (DTCM), ``top_ipc4`` 4-hart 1.000 and 0.833. ``make lint.idscp_dc_top
  lint.idscp_top lint-format lint-structure``, ``make elab.idscp_dc_top``, ``make mutants-check``:
  pass. Not run: ``make synth`` of the complex, ``elab.idscp_top``, the remaining unit and
  top-level tests.

Previous revision (four MSHRs in server-main: an entry frees at its last beat, the line-write
register, the fill tag is the MSHR index, fill requests unspaced from the cycle after the
allocation, the prefetcher's far target line + 5 and its rules; ``idscp_dc_park`` split):

* Streaming (``make test TESTS=top_stream``, the performance-targets figure: four harts,
  straight-line word loads, steady-state window), with the compute front end of the revision
  before its residue register: 3.99 bytes per cycle (with the residue register: 3.98, 19 stall
  cycles in the same 4,094-cycle window, not traced), 16,344 bytes in the
  4,094-cycle window with 8 stall cycles (no load retired), against the target of 4, which needs no
  stall cycle. The stall cycles all fall in the window's first 115 cycles, the start of four cold
  streams in step: their four demand misses hold every MSHR, the entries free 29 to 36 cycles after
  their allocation (the four bursts interleave on the read data channel), and the four next lines,
  needed about 33 cycles after the harts' first loads, cannot all be requested in time; from the
  third line on the harts are out of step and no cycle is lost. Before: 3.78 with four MSHRs (232
  stall cycles), 4.00 with six. One hart 3.61 (112 stall cycles in 1,136; 3.05 before), unrolled
  loop 4-hart / 1-hart 3.75 / 2.40 (3.75 / 2.41).
* Entry life, allocation to free (the probe of ``top_stream`` on the entries' valid bits): 28 cycles
  for each of the 129 entries freed in the one-hart window; in the four-hart window 28 to 38 cycles,
  mean 28.0, over 512 entries (28 unless a burst was interleaved). Before this revision at least 31
  cycles (until two cycles after the array write), plus the waits for a free tag and for the request
  spacing.
* Each change measured on the four-hart straight-line window: free at the last beat, the line-write
  register, the fill tag as the MSHR index and unspaced requests: 9 stall cycles (3.99; entry lives
  28 to 38, mean 29.3); adding the prefetch spacing (no prefetch within three cycles of an
  allocation), the far target line + 5 and the far rule with one free entry: 8 stall cycles (mean
  life 28.0), and the one-hart figure from 3.05 to 3.61 (with line + 3 a lone stream cannot request
  its lines 25 cycles ahead).
* Other read traffic (the same test, no target): harts 1..3 stream while hart 4 makes an uncached
  device load as often as every 64 cycles (it waits for each one's data, so it makes one per 108
  cycles) and an I-cache refill after each: 3.32 bytes per cycle (624 cycles without a load retire
  in the 3,679-cycle window, the traffic hart's retires among them; 34 uncached loads and 33 I-cache
  refills in the window; entry lives 28 to 36, mean 28.1). The same three harts with hart 4 idle:
  3.55 (391 stall cycles in 3,454: three streams share the MSHRs one line ahead each, and a hart
  loading a word every third cycle needs its next line 24 cycles after the prefetch, less than the
  25 cycles to the first beat).
* Area: two MSHRs fewer than the six of the previous revision (each 363 flops), the line-write
  register (312 bits of line, 27 of line address, 3 of state: 342 flops), the tag table, tag busy
  bits, held tag and request spacing counter gone (21 flops), the prefetch spacing counter (2
  flops): about 400 flops fewer in server-main; in bring-up (two MSHRs) about 320 more.
* Unit tests ``make test TESTS="dc dc_ctq dc_errors dc_fence dc_flush dc_inject dc_order dc_restart
  dc_stream dc_stupd dc_victim"``: 21 of 21 pass (every configuration they have; ``dc_stream``
  prints 3.94 bytes per cycle with four harts and 3.35 with one, before 3.94 and 3.67); line
  coverage of ``rtl/dcache`` from these tests alone 100 % (198 of 198 points), branches 97.9 %,
  every point of ``idscp_dc_lwr``, ``idscp_dc_mshr`` and ``idscp_dc_park_port`` reached. Top-level
  ``top_stream`` (server-main), ``top_rand_mt``, ``top_rand_cmp``, ``top_crc_ext``, ``top_errors``,
  ``top_lrsc``, ``top_buserr`` (both configurations) and ``top_ipc4`` (server-main, aggregate IPC
  1.000): pass. ``make lint.idscp_dc_top lint.idscp_top lint.idscp_top_bringup_min lint-format
  lint-structure``, ``make elab.idscp_dc_top elab.idscp_top``, ``make mutants-check``: pass.
* Synthesis (``make synth SYNTH_TOP=idscp_dc_top``, ASAP7, slow corner, unit constraints with inputs
  and outputs at 30 % of the 2500 ps period): no failing endpoint; worst slack 103.32 ps (input
  ``lsu_req_valid_i`` through the acceptance into a tag RAM's read row), worst register-to-register
  slack 226.54 ps (the store buffer's head pointer through the free-entry count and the acceptance
  into the same read row); no path of the fill path (fill response, MSHR entries, line-write
  register, write register) among the worst 20; 118,284 cells, 21,359.8 um2.

Revision before that (streaming loads: fill tags and six MSHRs, paced fill requests, prefetches into
the next 4 KB page, fill-buffer hits on arriving beats):

* Streaming (``top_stream``, the performance-targets figure: four harts, straight-line word
  loads, steady-state window): 4.00 bytes per cycle, no cycle without a load retire in the
  4,076-cycle window (before: 3.92, 85 such cycles in 4,160). Loop form 3.75 (3.69), one hart
  3.05 (3.05) and 2.41 (2.38).
* Each change measured on the straight-line figure (cycles without a load retire in the
  window): prefetches into the next page alone 49 (the stalls where two buffers cross a page
  gone; the start-up ones stay: the four harts miss at once and their second lines' fills find
  all four tags busy, the harts stay in step and their fills interleave on the read data
  channel, which delays every earlier line's later beats). With fill tags and eight MSHRs 36.
  Adding fill-buffer hits on arriving beats (and completing a W-stage miss from a beat that
  arrived after M): 254, the harts stay in step for the whole sequence. Pacing the requests four
  cycles apart (no interleaved bursts) on top: 0. Without the arriving-beat hit 7; without the
  W-stage completion 0 (not kept); without the page crossing 11. Pacing and page crossing with
  four MSHRs whose index is the tag (the previous structure): 330. With the final set and 4 / 5 /
  6 / 8 MSHRs: 46 / 0 / 0 / 0; with six or eight a sixth entry is in use once in the window, and
  six are kept for that margin.
* Area: two more MSHRs (each 363 flops, 312 of them the encoded line), the tag table (4 x 3
  bits, busy bits, the held tag, the spacing counter: 21 flops), a FIFO of 6 x 3 bits (27 flops
  instead of 15) and one more bit per parked slot's MSHR index: about 765 flops more in
  server-main; in bring-up (two MSHRs, two tags) 8 flops more.
* Unit tests ``dc dc_ctq dc_errors dc_fence dc_flush dc_inject dc_order dc_restart dc_stream
  dc_stupd``: 19 of 19 pass (every configuration they have; ``dc_stream`` prints 3.94 bytes per
  cycle with four harts and 3.67 with one, before 3.94 and 3.25). Top-level ``top_stream
  top_ipc4 top_rand_mt top_crc_ext``: pass (``top_ipc4`` aggregate IPC 1.000). ``make lint``
  and ``make elab``: pass. Not run for this revision: synthesis (the extra MSHRs and the
  arriving-beat path into M are not timed).

Previous revision (pipelined store update, TCM response slot, straight-line streaming
measurement):

* Store update: ``dc_stupd`` (new, both configurations): bursts of stores to warm lines
  acknowledged back to back (eight doublewords of two lines; the same word stored by every hart
  at the shortest acknowledge latency, then bytes of the other word of its doubleword; both lines
  of one set interleaved), every word loaded afterwards (hits, data from the reference model),
  and a check that updates read rows older than an earlier update's write (forwarding). It
  prints 1.00 updates per cycle for acknowledges in consecutive cycles (server-main: eight
  updates in eight cycles); the previous unit took one entry per five cycles at best.
* TCM response slot: CRC32 with table and buffer in the DTCM (``crc_ipc_dtcm``,
  ``crc_ipc4_dtcm`` in ``top_ipc`` / ``top_ipc4``): IPC 1-hart 0.513, 4-hart 0.833 (0.397 and
  0.769 with every TCM load parked), beside 0.713 and 1.000 from the cache. ``top_boot``'s
  compute hart (code in the ITCM, data in the DTCM) takes 1155 cycles (1228 parked).
* Unit tests ``dc dc_ctq dc_errors dc_fence dc_flush dc_inject dc_order dc_restart dc_stream
  dc_stupd cmp_directed cmp_random cmp_ipc``: all pass in every configuration they have.
  Top-level ``top_stream top_ipc top_ipc4 top_boot top_crc_ext``: pass; ``top_errors`` passes
  on bringup-min and fails on server-main at cycle 11,247 (before the compute harts start) in
  the interrupt controller's synchronizer assertion ``QIsDelayedInput``, identically with the
  unchanged RTL of the previous revision.
* Streaming: see Known limitations (``top_stream``, straight-line form 3.92 bytes per cycle).
* ``make lint.idscp_dc_top lint.idscp_cp_top lint.idscp_top``, ``lint-format``,
  ``lint-structure``, ``make elab.idscp_dc_top elab.idscp_cp_top``: pass. Not run for this
  revision: synthesis.

Earlier revision (restart cancel, error injection, store-update corrections on ``err_upd_o``,
context-queue pop from the peek):

* ``make lint.idscp_dc_top lint.idscp_cp_top``: Verilator ``-Wall`` and slang clean on both
  configurations; ``make elab.idscp_dc_top elab.idscp_cp_top`` (Yosys) passes on both; every
  changed file formatted with Verible. ``lint.idscp_top`` was not run (the complex's wiring of
  the new ports is outside this unit).
* ``make test`` with ``dc dc_errors dc_fence dc_flush dc_order dc_stream`` and ``cmp``
  (``cmp_random``, ``cmp_directed``, ``cmp_ipc``): all pass, both configurations where the test
  has them.
* New tests, both configurations, all pass: ``dc_restart`` (restart pulses in the current epoch
  of a hart parked on a held miss, while another hart loads every word of a line of the same set
  before, during and after the fill's write, and of a hart parked on a held device load; then
  random traffic with restarts), ``dc_inject`` (single- and double-bit flips of a fill's word 0,
  tag bit and tag parity bit flips of a fill, an index past the codeword, a flip in a store
  update's word corrected by the next update of the doubleword and reported on ``err_upd_o``, a
  poisoned fill whose load a restart cancelled (logged once, no completion, not allocated), a
  killed and a committed poisoned DTCM load) and ``dc_ctq`` (its own bench: a context-queue model
  on ``ctq_peek_i``; back-to-back pops of one hart, a pop of an empty queue served later on the
  bus, interleaved harts, killed pops with flushes, a hart that is not a destination, status
  reads and heartbeat writes, random traffic with words arriving; every result compared with
  the model evaluated in M). ``dc_ctq`` fails with a unit that never reads ``word[1]`` and
  ``dc_restart`` fails with a unit that ignores ``restart_i`` (both tried on a copy of the RTL).
* Not run for this revision: the top-level tests and synthesis (the figures below are of the
  previous revision). Not tested: a replay of a slot in flight through M and W when the slot is
  cancelled (the slot write is then ignored; no test reaches that cycle on purpose).

Before that:

* Lint (``make lint.idscp_dc_top lint.idscp_top``): Verilator ``-Wall`` and slang clean on both
  configurations; Verible format verified per file. ``make elab.idscp_dc_top`` (Yosys) passes on
  both configurations.
* Unit tests ``dc`` (random), ``dc_order``, ``dc_errors``, ``dc_fence``, ``dc_flush`` on
  server-main and bringup-min and ``dc_stream`` on server-main (``make test`` with those names):
  all pass with assertions on; the test plan lists what each covers. The compute-core tests
  ``cmp_random``, ``cmp_directed``, ``cmp_ipc`` and the top-level tests ``top_boot``,
  ``top_crc_ext``, ``top_ipc``, ``top_ipc4``, ``top_stream``, ``top_errors``, ``top_reset`` pass
  with this unit (IPC 1-hart 0.713, IPC 4-hart 1.000 in ``top_ipc`` / ``top_ipc4``; the
  straight-line streaming figure 3.92 bytes per cycle with 4 harts and the unrolled-loop figures
  3.70 and 2.38 in ``top_stream``).
* Streaming loads (``make test TESTS=dc_stream``; each hart word loads over its own cold 2 KB
  buffer, buffers contiguous, 20 cycles from the fill request handshake to the first beat, bytes
  of retired loads / cycles from first issue to last retire, round-robin issue, an accepted
  completion taking the next X slot): 3.94 bytes per cycle with 4 harts, 3.25 with one hart.
* Synthesis (``make synth SYNTH_TOP=idscp_dc_top``, ASAP7, unit constraints with inputs and
  outputs at 30 % of the 2500 ps period): no failing endpoint, worst slack 551 ps, worst
  register-to-register slack 747 ps; 111,779 cells, 20,494 um2 (20 register-file macros for the
  data RAMs). The worst paths run from the pipeline request's acceptance to the M-stage line
  register and the RAM read addresses; timed with the request inputs at 1200 ps instead, the same
  netlist keeps 101 ps of slack. In the complex (``make synth SYNTH_TOP=idscp_top``) no endpoint
  fails; its worst path (137 ps of slack) runs from the compute pipeline's W-stage valid through
  its X stage into this unit's M-stage line register.
* TCM loads park (known limitations): ``top_boot``'s compute hart, code in the ITCM and data in
  the DTCM, takes 1228 cycles instead of 1128 when its TCM loads were answered in W.

Known limitations
=================

* Write-back: the write-allocate of a store is decided in the store's W stage; a store whose W
  finds no free MSHR (or a parked load waiting for one) is written around as a partial line
  write and its line is not allocated. The store update of a write-back line whose fill is in
  flight is retried and holds the store updates of write-back segments until the fill is written
  (at most 63 cycles).
* Write-back: a fill whose victim is dirty waits in the line-write register for the victim's
  write-back through the store update pipeline (about six cycles, more while the pipeline is busy
  or the eviction buffer full); other complete lines wait in their MSHRs meanwhile. A stream of
  loads over dirty lines is therefore slower than over clean ones (no target; not measured).
* Write-back: every access that waits for its hart's stores (FENCE, FENCE.I, register-bus,
  fast-page, uncached and atomic accesses, cache-block operations) also waits for the
  write-backs held when it parked, whether or not they are its hart's.
* Write-back: the arrays hold one eviction request (a dirty way with a tag word error or a
  double-bit data error); one found while it is held is found again by the access that replays.
* Write-back: a write-back whose AXI response timed out leaves its AXI ID blocked in the AXI
  manager's timed-out ID table; the next write-back from the same eviction buffer entry then waits
  at the D-cache's memory port, and the fills behind it with it, until the late response arrives
  or firmware retires the table (the MSHRs avoid such an ID, the eviction buffer does not).
* Write-back: the timing of the new paths (the victim's dirty check in the write stage's grant,
  the tag word's syndrome beside the tag compare in M, the scrubber's eight decoders and encoders
  in G, the eviction buffer's beat register, the W stage's compares with the lines kept out of
  the cache by exclusive sequences beside those with the eviction buffer's lines, and the arrays'
  clear of the M-stage way: the W-stage load's double-bit decode, one compare and an AND into the
  store update's hit flop) has not been measured by synthesis.

* Streaming bandwidth: the target (4 bytes per cycle, four harts) needs a load retired in every
  cycle of the window; with four MSHRs ``top_stream`` measures 3.995 bytes per cycle (16,328
  bytes and 5 stall cycles in a 4,087-cycle window; the test prints 4.00), all of them 31 to 72
  cycles into the window: the target is missed. The four cold streams start in step (their first
  loads retire in four consecutive cycles) and each retires a load every fourth cycle, so each
  hart needs its second line's first beat 32 cycles after its first load, and that fill must be
  allocated within 7 cycles of the hart's second load in W (25 cycles from the allocation to the
  first beat); the four second lines are due within four cycles of each other. The four demand
  fills hold every entry and their last beats arrive 3 cycles apart (the AXI memory lets each
  due first beat interrupt a running burst, the interrupting burst runs on, then the oldest), so
  the entries are free for allocation 7, 10, 13 and 16 cycles after the first demand fill's first
  beat. The prefetches stay a burst (four cycles) apart, so the third and the fourth second-line
  fills come 3 and 6 cycles late: two loads park (2 stall cycles) and a younger load of one of
  those harts, issued before its load parked, is killed (1). Two harts that went on meanwhile
  park one cycle before their third line's first beat (2): one prefetch took an entry in the
  cycle after its last beat, the other waited for the spacing. From the fourth line on the streams are out of step and
  no cycle is lost. Measured alternatives (``make test TESTS=top_stream`` with the probe's trace,
  not kept): an entry allocated again in its last beat's cycle, 3 stall cycles (the two
  third-line parks gone), but its path (the fill response, the store update's stale marking and
  the line-write register's take, into the free-entry choice, the W-stage allocation and the
  entry registers) missed timing by 162.53 ps (``make synth SYNTH_TOP=idscp_dc_top``) and it
  changed the fill timing of ``dc_lwr``'s bring-up scenario (no waiting line marked stale); the
  pending prefetch allocated first and without the spacing, 6. Requests closer together meet the
  second lines but interleave their bursts: their entries then free together, the line-write
  register takes one line per three cycles, and the third lines, due within four cycles of each
  other 32 cycles later, come late instead. A cycle model of this start-up (outside the
  repository: the memory's burst order, the 25-cycle fill latency, the register's rate, entry
  reuse in the last beat's cycle) found no sequence of second-line allocation cycles, from the
  harts' first loads in W on, without a late second or third line; the only sequences without
  one allocate a second-line fill in the cycle of the first demand fill's last beat, before any
  hart's load reaches W after its restart (possible only from the demand miss itself), at exact
  cycles. In the steady state each hart holds one MSHR 28 cycles of every 32 (a line per 32
  cycles at a load every fourth cycle), so a stream whose next-line prefetch waits more than
  about six cycles for an entry, or whose fill is delayed that much by interleaved bursts, waits
  for its data; the AXI memory model answers each read's first beat exactly 20 cycles after its
  AR and lets a new burst interrupt an older one. Fewer harts are slower (three harts 3.55: one
  line ahead is too little at a load every third cycle), and other read traffic costs bandwidth
  (Status; reported, no target).
* TCM loads: their request leaves the unit from the TCM port's output register in M, so the data
  arrives one cycle after W. With the pipeline's response slot a load accepted in M completes in
  W + 1 (the slot costs the pipeline one issue cycle); without it (a load the pipeline did not
  predict to read a TCM), or when the TCM port was busy, the load parks and completes through
  ``lsu_cpl`` (the hart's younger instructions are refetched). A second X load of a hart waits
  for the response of the first (one TCM read per hart in flight).
* Store write errors are not retried; the entry is retired.
* Exclusive accesses: a restart that cancels an SC or AMO after its exclusive write was sent
  does not withdraw the write; the subordinate may perform it although the hart never sees the
  result (section Exclusive accesses). Every exclusive read and every successful exclusive
  write costs a line invalidation, also in a non-cacheable exclusive-capable segment, where no
  line can be present. One invalidation runs at a time for all harts.
* Exclusive accesses to a write-back segment: while a line is kept out of the cache (Interplay),
  also between an LR and its SC and as long as a reservation stays valid, every load miss of it
  is an uncached read (it waits for its hart's stores) and every store to it a partial line
  write. A cancelled slot's exclusive write that is never acknowledged (a subordinate that never
  answers, with the AXI time-out off) keeps its line out of the cache and holds the hart's next
  exclusive sequence before its invalidation.
* Exclusive accesses: the timing of the new paths (the exclusive write's word, one adder from
  the slot's flops into the uncached port register; the store update's lookup select between
  the store-buffer entry and the line invalidation) has not been measured by synthesis.
