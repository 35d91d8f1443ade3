==================
Instruction cache
==================

The folder ``rtl/icache`` holds ``idscp_ic_top``, the instruction cache of the compute core,
shared by all compute harts. It takes ``parameter idscp_cfg_pkg::cfg_t Cfg`` (default
``CfgServerMain``) and checks ``cfg_check(Cfg)`` at elaboration.

Geometry: ``Cfg.ic_bytes`` bytes, ``Cfg.ic_ways`` ways, 32-byte lines, 64-bit fetch blocks
(server-main: 16 KB, 2 ways, 256 sets; bringup-min: 1 KB, direct mapped, 32 sets). Set index
``addr[5+S-1:5]`` with ``S = log2(sets)``, tag ``addr[31:5+S]``.

Interface
=========

============================ ===== ========================= ======================================
port                         dir   type                      function
============================ ===== ========================= ======================================
``clk_i``, ``rst_ni``        in    logic                     clock, asynchronous active-low reset
``req_valid_i``              in    logic                     lookup request (front end F1)
``req_ready_o``              out   logic                     lookup accepted when valid and ready
``req_i``                    in    ``ic_req_t``              hart id, block address, epoch
``rsp_valid_o``              out   logic                     answer, exactly one cycle after accept
``rsp_o``                    out   ``ic_rsp_t``              hit, 64-bit block, error
``refill_done_o``            out   ``[N-1:0]``               pulse: the hart's awaited line is done
``invalidate_i``             in    logic                     pulse: invalidate every line
``invalidate_busy_o``        out   logic                     invalidation not yet complete
``enable_i``                 in    logic                     0: no line is looked up or allocated
``epoch_i``                  in    ``epoch_t [N-1:0]``       current epoch of each hart
``check_i``                  in    logic                     pulse: start the check walk
                                                             (default: 0)
``check_busy_o``             out   logic                     check walk not yet complete
``mem_req_valid_o``          out   logic                     refill request to the AXI manager
``mem_req_ready_i``          in    logic                     refill request accepted
``mem_req_o``                out   ``mem_req_t``             refill request
``mem_rsp_valid_i``          in    logic                     refill data beat
``mem_rsp_i``                in    ``mem_rsp_t``             refill data beat
``err_o``                    out   ``err_event_t``           parity error event to the EMU
``inj_data_i``               in    ``inj_ctrl_t``            injection into the data array
                                                             (default: disarmed)
``inj_tag_i``                in    ``inj_ctrl_t``            injection into the tag array
                                                             (default: disarmed)
``inj_data_done_o``          out   logic                     pulse in the injected data write
``inj_tag_done_o``           out   logic                     pulse in the injected tag write
============================ ===== ========================= ======================================

``N`` = ``Cfg.num_cmp_harts``; per-hart arrays are indexed by ``hart id - 1``.

Lookup
------

* A lookup is accepted in a cycle with ``req_valid_i`` and ``req_ready_o`` high; ``req_i.addr``
  bits [2:0] are ignored. ``rsp_valid_o`` is high exactly in the next cycle, and only then.
* ``req_ready_o`` is driven from registers: it is low in every cycle in which a refill beat is
  written into the arrays and in every cycle of a check walk (below), high otherwise. It does not
  depend on ``req_valid_i``. The front end gives the port round-robin to the harts that wait for
  it while it is low (the lookup port's turn, front-end chapter, fetch thread select).
* Answer, in this order of precedence:

  1. The hart has a delivery record (below) whose address matches: ``hit = 1``; an error record
     answers ``error = 1``, ``data = 0``; an uncached-data record answers ``error = 0`` with the
     recorded block.
  2. ``enable_i`` was high at the lookup, a way of the set is valid with an equal tag and neither
     its tag nor its data has a parity error: ``hit = 1``, ``error = 0``, ``data`` = the block.
  3. Otherwise a miss: ``hit = 0``, ``error = 0``, ``data`` = 0.

  Every lookup of a hart deletes that hart's delivery record (it is used once, by the retry that
  follows the ``refill_done`` pulse).

Misses and refills
------------------

* Up to two refills are in progress at a time (refill slots, memory-port tags 0 and 1). A miss
  joins the slot of the same line (enabled) or of the same block (uncached, below); otherwise it
  allocates a free slot when the set allows it (two slots of one set always use different ways;
  a direct-mapped cache refills one line per set at a time); otherwise the hart is recorded as a
  waiter of the lowest busy slot and retries when that slot completes. Every missing hart is
  therefore always recorded in exactly one slot. A hit of one hart is never delayed by another
  hart's miss.
* Enabled refill: ``mem_req_o = {src MEM_SRC_IC, hart and epoch of the first missing hart,
  tag = slot, addr = missed block address (critical doubleword), write 0, burst 1, size 3,
  privileged 1, instr 1, wdata 0, wstrb 0}``. Beats arrive critical doubleword first, wrapping
  (a shortened completion on error ends with ``last``).
* The victim way is chosen at miss time: a way with a parity error, else an invalid way, else
  the not-recently-used way of the set (one bit per set, updated on every hit and allocation),
  never a way another slot is refilling.
* Each beat is registered and written into the data array in the next cycle (``req_ready_o``
  low in that cycle). The first written beat also writes the tag and clears the victim way's
  valid bit; the valid bit is set in the cycle of the last beat's write, and only if no beat had
  ``error`` or ``poison``, no ``invalidate_i`` occurred since the miss, and the refill was enabled.
  Other harts hitting the other way of the set are never disturbed.
* ``refill_done_o[h]`` pulses in the cycle after the last beat's write for every waiting hart
  ``h`` whose ``epoch_i[h]`` still equals the epoch it had when it was recorded. A hart whose
  epoch changed gets no pulse and no delivery record; its refill still completes into the cache.
* A refill with an error or poisoned beat leaves the line invalid and gives each current-epoch
  waiter an error delivery record for the missed line: that hart's next lookup of any block of the
  line answers ``hit = 1, error = 1`` (instruction access fault); a later lookup misses again.
* ``enable_i`` low at a miss: the slot reads only the missed block (``burst 0``, ``size 3``); the
  beat is not written into the arrays; each current-epoch waiter of that block gets a delivery
  record with the block's data (or an error record), which its retry consumes. Lookups made while
  ``enable_i`` is low never hit in the arrays.

Invalidation
------------

``invalidate_i`` (one cycle) clears every valid bit at the end of that cycle, so lookups accepted
after it miss; refills in progress complete but do not set their line valid.
``invalidate_busy_o`` is high only in the cycle of ``invalidate_i`` (the invalidation takes one
cycle).

Parity and error events
-----------------------

Tags carry one even parity bit, data one parity bit per 32 bits, stored with the line and checked
at every lookup on valid ways (tags of every way, data of the hit way). A parity error clears
that way's valid bit and raises one ``err_o`` event one cycle after the answer. When the error
is in the way whose tag equals the lookup's (a data parity error of the hit way, or a tag
parity error, which keeps its way from hitting), the lookup answers a miss and the line is
refetched by the normal miss path into the failing way; a tag parity error in another way of the
set does not change the answer (rule 2: a clean hit stays a hit). The event:
``src = ERR_SRC_IC``, ``sev = SEV_CORRECTED``, ``hart`` and ``addr`` (block address) of the
lookup, ``syndrome[0]`` tag parity error, ``syndrome[1]`` data parity error (bits [31:0]),
``syndrome[2]`` data parity error (bits [63:32]), ``syndrome[3]`` way, other bits zero. Refill
bus errors are logged by the AXI manager, not here.

``syndrome[3]`` is 1 when the error is in way 1 only.

Check walk
----------

The check walk reads every stored line through the parity checks, so that an error in a line
that no lookup reaches (a way that does not hit, a doubleword that is not fetched) is found and
logged. It is started by ``check_i`` (register IC_CTRL[2], register chapter) and takes
``Sets * 4`` reads (server-main 1,024, bringup-min 128).

* ``check_i`` high while no walk runs starts a walk; while one runs it is ignored.
* The walk visits the indices {set, doubleword} 0 to ``Sets * 4 - 1`` in order. From the cycle
  after ``check_i`` until its last read, lookups are refused (``req_ready_o`` low). In each of
  these cycles in which no refill beat is written, the walk reads the tag of the set and the
  doubleword from every way; a refill beat write takes the arrays first and the walk waits one
  cycle. Refills in progress therefore complete; no new miss starts, as no lookup is accepted.
* In the cycle after a read the words are checked on every way that is valid in that cycle
  (valid bit set; no tag compare, ``enable_i`` ignored): the tag's parity and both data parity
  groups. A way with an error is invalidated; a later lookup of the line misses and refetches it.
  Invalid ways are not checked (their contents are not defined; a refill writes tag and data
  before it sets the valid bit).
* Errors of one read give one ``err_o`` event, one cycle after the check: ``src =
  ERR_SRC_IC``, ``sev = SEV_CORRECTED``, ``hart = 0``, ``addr`` = {the stored tag of the lowest
  failing way, set, doubleword, 0}, ``syndrome[0]`` a tag parity error in any way,
  ``syndrome[2:1]`` the data parity groups of the lowest way with a data error, ``syndrome[3]``
  1 when the errors are in way 1 only, ``syndrome[4]`` 1 (found by the check walk; 0 in lookup
  events), other bits 0.
* ``check_busy_o`` is high from the cycle of ``check_i`` to the cycle of the last check, so the
  event of the last check is on ``err_o`` in the first cycle with ``check_busy_o`` low.
* An ``invalidate_i`` during the walk clears the valid bits as usual; the walk then finds no
  valid way.

Error injection
---------------

While ``inj_data_i.armed`` is 1, the next refill write of the data array (one beat, any way)
flips codeword bit ``bit_a`` and, with ``two``, bit ``bit_b``, and ``inj_data_done_o`` is 1 in
that write cycle. Data codeword: bits 0..63 the block, bit 64 the parity of bits [31:0], bit 65
the parity of bits [63:32]; the 7-bit index of ``inj_ctrl_t`` (0..127) reaches every bit, the two
parity bits included. ``inj_tag_i`` does the same for the next tag write (the first beat
of a refill): bits 0..TagW-1 the tag, bit TagW its parity (TagW = 19 at server-main, 22 at
bringup-min). An index past the codeword flips nothing. The register block clears ``armed`` on
the done pulse. Writes of an uncached (``enable_i`` low) refill are not array writes and do not
count. Parity detects an odd number of flipped bits per group (tag; data bits [31:0] with bit 64;
data bits [63:32] with bit 65): two flips in one group are not detected.

Microarchitecture
=================

* ``idscp_ic_check``: the check walk's state (active flag, index counter), the read of each
  cycle and the registered index of the words being checked; ``busy_o``.
* ``idscp_ic_top``: per way one tag RAM (``Sets`` x ``TagW + 1``) and one data RAM
  (``4 * Sets`` x 66), ``idscp_ram_1p``; valid bits (``Ways * Sets`` flops) and replacement bits
  (``Sets`` flops); F2 compare, parity, way select, delivery-record match, victim choice; error
  event register.
* ``idscp_ic_refill``: two refill slots (line or block address, way, beat counter, error,
  no-allocate, first requester's hart and epoch), per slot a waiter mask with each waiter's epoch
  and a retry mask; memory-request lock; beat register; completion and ``refill_done`` register;
  per-hart delivery records.
* Timing: RAM outputs -> 19-bit tag compare and 20-bit parity in parallel -> way select (2:1) ->
  answer. The data parity (33-bit XOR per half) runs in parallel with the compare. The miss
  decision, slot search (two line compares, registered lookup address) and victim choice follow
  the compare but end in registers of the cache; the front end's F2 logic follows the answer.
* The arrays are never read and written in the same cycle: ``req_ready_o`` is low with the
  registered-beat valid, and the check walk reads only in cycles without it.
* Check walk: the RAM address multiplexers take the walk's index when the walk's active flag (a
  flop) is set; the lookup address passes one more 2:1 multiplexer. The walk's check uses the
  same parity trees as a lookup, from the RAM outputs, and ends in the valid bits and the error
  event register.

Verification status
-------------------

Run by the designer together with the front end (see the front-end chapter): cold misses of four
harts on different lines, refills with random memory-request back-pressure, joins, hits under
other harts' misses, conflict placement in the same set. Lint (Verilator ``-Wall``, slang) and
Yosys checks clean at both configurations. Not run in simulation: parity errors (need error
injection), refill errors, the disabled mode, invalidation under traffic, epoch changes.
Error-injection registers for the arrays are not part of this block (no register-bus port).
The injection inputs are run by the I-cache test ``ic_parity`` (``make test TESTS=ic_parity``:
tag, data and tag-and-data parity errors injected into a refill, and a clean hit with a tag
parity error in the other way of the set) and the top-level ``top_inject_reach`` (data parity
bits 64 and 65).

The check walk is run by ``ic_check`` (``make test TESTS=ic_check``, both configurations: walks
of an empty cache and of clean lines, errors planted in lines no lookup reaches, a walk with a
refill in flight and a waiting lookup, a second command, an invalidation during the walk; the
test plan lists its checks), by ``rb_status`` (the IC_CTRL command and busy bit) and, in the
complex, by the fault-injection samples and campaign, whose sweep starts it at the end of every
run (``doc/seu.rst``). ``make test TESTS="ic_parity top_ipc top_crc_ext top_rand_cmp"`` passes
with it. ``make synth SYNTH_TOP=idscp_ic_top`` (ASAP7, 2500 ps, before placement): worst setup
slack 830 ps, register to register 1,047 ps; 13,429 cells (18 RAM macros), 1,635 registers.
