==========================
Context transfer queue
==========================

The folder ``rtl/ctq`` holds the context transfer queue (CTQ) and the hart fast-page responder.
The control core configures a transfer and pushes context words through the CTQ register block
of the private segment (``BLK_CTQ``, ``0x0021_2000``); the compute harts pop them through their
fast page (``0xFFFF_F800``), either on the load-store unit's hit path (a combinational view of the
queue) or on the fast-page bus. The top module is ``idscp_ctq_top``; every module takes
``parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain``.

Every flop of the folder is an ``idscp_tmr_reg`` (three copies, bitwise vote, voted value written
back every cycle). The folder holds no other flop.

N is ``Cfg.num_cmp_harts`` (4 in server-main, 2 in bringup-min), E is ``Cfg.ctq_entries`` (16 in
server-main, 4 in bringup-min). Per-hart vectors are indexed by h - 1 for hart id h (1..N).
"Cycle t" is the cycle in which a request is accepted (valid and ready high) or an input is
sampled; a register written at the end of cycle t shows its new value in cycle t + 1.

Interface
=========

======================== ===== ========================== ==========================================
signal                   dir   type                       meaning
======================== ===== ========================== ==========================================
``clk_i``                in    logic                      ``clk_core``
``rst_ni``               in    logic                      asynchronous active-low reset
``rb_req_valid_i``       in    logic                      CTQ register block request
``rb_req_ready_o``       out   logic                      0 only for a PUSH that waits for room
``rb_req_i``             in    ``rb_req_t``               ``addr[11:2]`` decoded
``rb_rsp_valid_o``       out   logic                      one-cycle pulse, cycle t + 1
``rb_rsp_o``             out   ``rb_rsp_t``               rdata 0 for writes and errors
``peek_o[h-1]``          out   ``ctq_peek_t``             hit-path view of hart h
``pop_valid_i``          in    logic                      hit-path pop commit (load in W)
``pop_hart_i``           in    ``hart_id_t``              hart of the committed pop
``fp_req_valid_i``       in    logic                      fast-page request
``fp_req_ready_o``       out   logic                      0 while a pop waits
``fp_req_i``             in    ``rb_req_t``               ``master``, ``hart``, ``addr[10:2]``
``fp_rsp_valid_o``       out   logic                      one-cycle pulse
``fp_rsp_o``             out   ``rb_rsp_t``               popped word, status, or error
``hart_cancel_i[h-1]``   in    logic                      level: restart or quiesce of hart h
``hb_set_o[h-1]``        out   logic                      one-cycle pulse: heartbeat of hart h
``handover_irq_o[h-1]``  out   logic                      level: hand-over interrupt of hart h
``done_irq_o``           out   logic                      level: transfer done (control core)
``err_o``                out   ``err_event_t``            voter disagreements (corrected)
======================== ===== ========================== ==========================================

Every output is driven from voted flops, except ``rb_req_ready_o`` (combinational from the
request's address and write bit and from flops), ``fp_req_ready_o`` (from flops) and
``peek_o`` (a multiplexer of voted flops).

Transfer states
===============

The CTQ is in one of four states, visible in STATUS:

=========== ================================================================================
state       meaning
=========== ================================================================================
IDLE        after reset, and after CMD bit 1 in DONE. No destination; every pop is an error.
ACTIVE      after an accepted CONFIG with a non-zero word count. STATUS.busy = 1.
DONE        every destination has read every word (or CONFIG had word count 0).
            STATUS.done = 1, ``done_irq_o`` = 1.
ABORTED     after CMD bit 0 (in any state). STATUS.aborted = 1; every pop is an error.
=========== ================================================================================

Registers (control core, ``BLK_CTQ``)
=====================================

Offsets are those of ``idscp_regmap_pkg`` (``CTQ_CONFIG`` ... ``CTQ_STATUS``). Registers are
decoded on ``addr[11:2]``; byte and halfword accesses reach the word that holds them. The fabric
admits only the control core (read and write) and the AXI subordinate and debug bus (read only);
the block does not look at ``master``.

============ ======= ======= ===============================================================
register     offset  reset   fields
============ ======= ======= ===============================================================
CONFIG       0x000   0       [7:0] destination hart mask (bit h = hart id h), [23:8] word
                             count, [31] broadcast; [30:24] read as 0
PUSH         0x004   -       write: push one data word; read: 0
CMD          0x008   -       write: [0] abort, [1] acknowledge done; read: 0
STATUS       0x00C   0       [7:0] level (occupied entries), [8] busy (ACTIVE), [9] done
                             (DONE), [10] aborted (ABORTED), [15:11] 0, [31:16] words still
                             to be pushed in this transfer
============ ======= ======= ===============================================================

Any other offset of the block: error response, no effect. Writes to STATUS are ignored (no
error). Every register access gets its response in cycle t + 1.

CONFIG write
------------

* The written bytes (strobes) are merged with the current CONFIG value; the merged value is
  checked. It is rejected with an error response, and nothing changes, when:

  - the state is ACTIVE (a transfer is running: abort it first), or
  - the mask is 0, or has bit 0 set (the control core), or has a bit above N set (a hart that
    does not exist).

* An accepted CONFIG (response without error) in IDLE, DONE or ABORTED: CONFIG takes the merged
  value (bits [30:24] stored as 0), the queue is emptied, every pointer and counter is reset,
  words still to be pushed = word count, every hand-over interrupt is cleared, ``done_irq_o``
  falls. From cycle t + 1 the state is ACTIVE (word count > 0) or DONE (word count 0:
  ``done_irq_o`` rises in cycle t + 1).

PUSH write
----------

* ACTIVE with words still to be pushed > 0 and level < E: the word is accepted in cycle t
  (``rb_req_ready_o`` = 1), stored in the next entry (bytes without strobe are stored as 0),
  level + 1, words still to be pushed - 1, response without error in t + 1. The word is visible on
  ``peek_o`` and in every destination's available count from cycle t + 1.
* ACTIVE with words still to be pushed > 0 and level = E (full): ``rb_req_ready_o`` = 0; the
  request is held by back-pressure until an entry frees. An entry freed by a pop in cycle u makes
  ``rb_req_ready_o`` = 1 in cycle u + 1. Pushes are accepted back to back, one per cycle.
* ACTIVE with words still to be pushed = 0 (a push past the word count), or any other state:
  error response in t + 1, the word is dropped, nothing changes.
* A held push blocks the control core's private register port, so a CMD abort cannot arrive
  behind it. Firmware that cannot be sure the destinations will pop must read STATUS.level
  before pushing more than E words ahead of the slowest destination.

CMD write
---------

* Bit 0 (abort), taken when strobe 0 is set and ``wdata[0]`` = 1, in any state: from cycle t + 1
  the state is ABORTED, level 0, every read pointer and available count 0, words still to be
  pushed 0, every hand-over interrupt low, ``done_irq_o`` low, ``peek_o[*].dest`` and
  ``peek_o[*].avail`` 0. A pop waiting in the fast-page responder in cycle t, and a fast-page pop
  accepted in cycle t, are answered with an error in cycle t + 1. A hit-path pop commit in cycle
  t is ignored. Every later pop is an error until the next accepted CONFIG. CONFIG keeps its
  value (it reads back the aborted transfer's configuration).
* Bit 1 (acknowledge done), taken when strobe 0 is set and ``wdata[1]`` = 1: in DONE the state
  becomes IDLE in t + 1 and ``done_irq_o`` falls; in other states no effect. With both bits set,
  abort wins.
* Response without error in t + 1 in every case.

Pops
====

A destination is a hart whose bit is set in CONFIG's mask while the state is ACTIVE or DONE.

Broadcast (CONFIG[31] = 1)
--------------------------

Every destination reads every word of the transfer, in push order, through its own read
pointer. An entry frees when every destination has read it (level - 1 in the cycle after the
pop of the last destination that had not read it). A destination's available count is the
number of pushed words it has not read yet.

Shared stream (CONFIG[31] = 0)
------------------------------

The words form one stream shared by the destinations: each word goes to exactly one destination,
the one whose pop takes it (first come, first served; pops are taken one per cycle in the order
described below). Every pop frees its entry. The available count of every destination is the
level. The transfer is done when word count words were popped.

Order and number of pops per cycle
----------------------------------

At most one pop takes a word per cycle. A hit-path commit (``pop_valid_i``) in cycle t takes
effect in t; a fast-page pop (new or waiting) that could take a word in the same cycle waits
for the next cycle.

Done
----

The transfer is done when every word count word was pushed and every entry freed (broadcast:
every destination read every word; shared stream: word count words were popped). The state is
DONE from the cycle after the pop that freed the last entry; ``done_irq_o`` = 1 from that
cycle, until an accepted CONFIG, CMD bit 1 or CMD bit 0.

A word is exhausted for hart h when the state is ACTIVE or DONE, words still to be pushed = 0
and the hart's available count is 0: the hart will get no more words in this transfer. A pop of
an exhausted destination is answered with an error (a waiting pop too, in the cycle the
condition holds; in the shared stream this happens to the harts still waiting when other harts
took the last words).

Hand-over interrupt
-------------------

``handover_irq_o[h-1]`` rises in cycle t + 1 for every destination h when the first PUSH of the
transfer is accepted in cycle t (the hart's first word is valid in t + 1). It falls in the cycle
after any of: the hart's first pop that takes a word or is answered with an error (hit-path
commit that takes effect, or fast-page CTQ_POP response), an abort, an accepted CONFIG, the
transfer becoming DONE. A waiting fast-page pop does not clear it until it is answered. It is
not raised again within a transfer.

Hit path (``peek_o``, ``pop_valid_i``)
--------------------------------------

``peek_o[h-1]`` is combinational from voted flops:

* ``dest``: hart h is a destination (mask bit h and state ACTIVE or DONE).
* ``word[0]`` = the entry at hart h's read pointer, ``word[1]`` = the entry at read pointer + 1
  (modulo E). Entries that are not valid show stale data.
* ``avail[0]`` = broadcast and state ACTIVE and ``dest`` and available count >= 1;
  ``avail[1]`` = the same with available count >= 2. Outside broadcast both are 0: the shared
  stream cannot be read speculatively by two harts, and its pops take the fast-page bus.

``pop_valid_i`` with ``pop_hart_i`` = h in cycle t commits a pop of hart h: it takes effect (the
hart's read pointer + 1, its available count - 1, the entry freed if no other destination still
has to read it) when ``peek_o[h-1].avail[0]`` is 1 in cycle t and no abort is accepted in cycle
t. Otherwise it is ignored. A commit never waits and is never refused for another reason: the
word at the read pointer cannot leave the queue before hart h read it. The view of cycle t + 1
already reflects the commit (``word[0]`` of t + 1 is ``word[1]`` of t).

Fast-page responder
===================

The fast page is decoded on ``fp_req_i.addr[10:2]`` (``FP_CTQ_POP``, ``FP_CTQ_STATUS``,
``FP_HEARTBEAT`` of ``idscp_regmap_pkg``); the upper address bits are not looked at (the
load-store unit routes only fast-page addresses here). The hart is ``fp_req_i.hart``. A request
whose ``master`` is not ``RB_MST_CMP`` or whose hart is 0 or above N is answered with an error
and has no effect.

Responses come in request order (register-bus protocol). A request accepted in cycle t is
answered in t + 1, except a CTQ_POP that waits: it is answered one cycle after the cycle in which
it takes a word or is answered with an error. ``fp_req_ready_o`` is 0 from cycle t + 1 (a pop
accepted in t waits) through the cycle in which the waiting pop takes a word or gets its error;
it is 1 again in the response cycle. Without a waiting pop one request is accepted per cycle.

**Limit.** The register-bus response carries no hart, so responses must stay in order and a
waiting pop holds the fast-page bus: other harts' fast-page requests (their pops, CTQ_STATUS
reads and heartbeats) wait until it is answered. In broadcast mode a hart whose pops use the
fast-page bus while another hart waits on an empty view can deadlock with a full queue (the
control core's push waits for room, room waits for the lagging hart, the lagging hart waits
behind the waiting pop). The hit path avoids this for every word that is available. Removing the
limit needs a hart field on the fast-page response (see Known limitations).

CTQ_POP (read)
--------------

Checked in cycle t (and for a waiting pop, in every cycle it waits), in this order:

1. state ABORTED, or an abort accepted in the same cycle: error.
2. hart h is not a destination: error (only for a new request; a waiting pop's hart stays a
   destination, since CONFIG is refused while ACTIVE).
3. ``hart_cancel_i[h-1]`` = 1: error, no word taken.
4. exhausted for hart h: error.
5. available count >= 1 and no hit-path commit takes effect in this cycle: the pop takes the
   word at hart h's read pointer (the same bookkeeping as a hit-path commit); response with the
   word, without error.
6. otherwise the pop waits (``fp_req_ready_o`` = 0 from the next cycle) and is checked again in
   the next cycle.

A write to CTQ_POP is an error with no effect.

CTQ_STATUS (read)
-----------------

rdata [7:0] = available count of hart h in cycle t (0 when not a destination), [8] = hart h is a
destination, [9] = state ABORTED, other bits 0. A write is an error.

HEARTBEAT (write)
-----------------

``hb_set_o[h-1]`` pulses for one cycle in t + 1, response without error in t + 1. A read is an
error.

Any other offset: error, no effect.

Restart or quiesce (``hart_cancel_i``)
--------------------------------------

While ``hart_cancel_i[h-1]`` is 1, a waiting pop of hart h and every new pop of hart h are
answered with an error and take no word (the requester drops the response by its epoch). Hit-path
commits are not affected.

Voter errors (``err_o``)
========================

The ``err_o`` of every ``idscp_tmr_reg`` instance is ORed into one disagreement flag per cycle.
A disagreement in cycle t gives ``err_o.valid`` = 1 in cycle t + 1 (from a flop), with ``src`` =
``ERR_SRC_CTQ_VOTER``, ``sev`` = ``SEV_CORRECTED``, ``hart`` 0, ``addr`` 0, ``syndrome`` 0. An
upset in one copy is masked by the vote and scrubbed at the next edge, so one upset gives one
event. The other fields of ``err_o`` are constant; ``valid`` is 0 in reset.

Latency summary
===============

=============================================== ==============================================
event in cycle t                                visible
=============================================== ==============================================
register request accepted                       response in t + 1
CONFIG accepted                                 ACTIVE (or DONE) and ``peek_o.dest`` in t + 1
PUSH accepted                                   ``peek_o`` word and avail, STATUS level,
                                                CTQ_STATUS count, hand-over interrupt in t + 1
hit-path commit or fast-page pop takes a word   pointer, counts, ``peek_o`` in t + 1; freed
                                                entry: level - 1 and push ready in t + 1
pop that frees the last entry                   DONE, ``done_irq_o`` in t + 1
CMD abort accepted                              ABORTED and everything cleared in t + 1;
                                                waiting pop's error response in t + 1
fast-page request (not waiting)                 response in t + 1
HEARTBEAT accepted                              ``hb_set_o`` pulse and response in t + 1
voter disagreement                              ``err_o.valid`` in t + 1
=============================================== ==============================================

A 32-word broadcast to 4 harts with hit-path pops: CONFIG in cycle 0, the first push no earlier
than cycle 1 (the control core's bus), each hart can pop a word per cycle once it is visible, and
the four harts share one pop per cycle: about 4 x 32 = 128 pop cycles after the words are pushed.

Microarchitecture
=================

* ``idscp_ctq_pkg``: state encoding and register field positions.
* ``idscp_ctq_store``: E entries of 32 bits (one ``idscp_tmr_reg`` each, enabled by the push
  that writes it) and the per-hart read multiplexers of ``peek_o``.
* ``idscp_ctq_ctrl``: the register block, the transfer state, CONFIG, the write pointer, level,
  words still to be pushed, the read pointer and available count of every hart, the
  hand-over flags and the pop selection (hit-path commit first, then the fast-page pop).
* ``idscp_ctq_fp``: the fast-page responder: request decode, one waiting-pop slot, the response
  register and the heartbeat pulses.
* ``idscp_ctq_top``: connects the three and registers the ORed voter flags into ``err_o``.

Freeing uses no minimum search over the read pointers: since every destination reads in order,
the oldest entry frees when the popping hart is the only destination whose available count
equals the level (the only one that has not read the oldest entry). The available counts,
level and words still to be pushed are counters, so ``avail`` and full and exhausted decisions
are compares of small registers.

Known limitations
=================

* Fast-page responses are in order; a waiting pop holds the fast-page bus (see the limit
  above). A hart id on the fast-page response (for example a ``hart`` field in the response or a
  separate response-hart output) would allow one waiting pop per hart.
* A held PUSH blocks the control core's private register port until a destination pops.
* Only one pop per cycle across the harts, so a broadcast to k harts takes at least k cycles per
  word.

Verification status
===================

Run: ``make lint.idscp_ctq_top`` (Verilator -Wall and slang, with and without
``IDSCP_BRINGUP_MIN``; the top's default configuration is server-main in both runs),
``make elab.idscp_ctq_top`` (Yosys: no latch, loop, undriven or multiply driven net) and
``make elab-tmr.idscp_ctq_top`` (synthesis and ``lint/tmr_check.py``: 2037 flops, 679
triplicated bits, no flop outside a triplicated register; server-main parameters only) are
clean; ``grep -rnE 'always_ff|always_latch|always *@' rtl/ctq`` finds nothing.

``dv/unit/ctq_smoke`` (``make test TESTS=ctq_smoke``, seed 1) passes in server-main (608 checks)
and bringup-min (193 checks). It is a smoke test, not the unit test: directed transfers
(broadcast to every hart with 2E + 3 words, shared stream with 3E + 1 words, broadcast to one
hart) with random hit-path and fast-page pops, reset values, illegal masks, CONFIG while busy,
a push past the count, pops of non-destinations and after the words are exhausted, an abort with
a waiting pop, a cancelled waiting pop, word count 0, done acknowledge, a heartbeat pulse and one
voter upset. Expected words come from the pushed sequence. It does not check cycle-exact
latencies of every output, byte strobes, byte and halfword addresses, reads of write-only
registers, CTQ_STATUS in the shared stream, wrong-direction fast-page accesses, requests from
other masters, the hand-over interrupt of every hart in every case, or upsets of every register.
The unit test and reference model of this chapter are not written yet.
