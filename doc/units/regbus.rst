==========================
Register bus fabric
==========================

The folder ``rtl/regbus`` holds ``idscp_rb_fabric``, which connects six register-bus requesters
to the 4 KB register blocks of the shared and the private register segments; ``idscp_rb_status``,
and the status and control block of the shared segment. Both
take ``parameter idscp_cfg_pkg::cfg_t Cfg`` and check ``cfg_check(Cfg)`` at elaboration.
Requests and responses are ``rb_req_t`` and ``rb_rsp_t`` of ``idscp_pkg``.

Interface
=========

Requester ports (fabric is the responder), for ``<m>`` in ``cc``, ``ccp``, ``cmp``, ``extw``,
``extr``, ``dbg``: ``<m>_req_valid_i``, ``<m>_req_ready_o``, ``<m>_req_i``, ``<m>_rsp_valid_o``,
``<m>_rsp_o``.

======== ===================================== ====================================
``<m>``  requester                             reaches
======== ===================================== ====================================
cc       control-core data port                shared segment, read and write
ccp      control-core private data port        private segment, read and write
cmp      compute load-store unit               shared segment, read and write
extw     AXI subordinate, write channel        shared RW, private read only
extr     AXI subordinate, read channel         shared RW, private read only
dbg      debug system bus                      shared RW, private read only
======== ===================================== ====================================

Block ports (fabric is the requester), arrays indexed by ``idscp_regmap_pkg::rb_block_e``
(``NumRbBlocks`` = 11 entries):

======================= ====== ====================================== ============================
port                    dir    type                                   function
======================= ====== ====================================== ============================
``blk_req_valid_o``     out    ``logic [NumRbBlocks-1:0]``            request valid per block
``blk_req_ready_i``     in     ``logic [NumRbBlocks-1:0]``            block accepts the request
``blk_req_o``           out    ``rb_req_t [NumRbBlocks-1:0]``         request per block
``blk_rsp_valid_i``     in     ``logic [NumRbBlocks-1:0]``            response valid per block
``blk_rsp_i``           in     ``rb_rsp_t [NumRbBlocks-1:0]``         response per block
======================= ====== ====================================== ============================

Block ``b`` occupies the 4 KB window at ``rb_block_base(b)``; ``rb_block_private(b)`` tells the
private-segment blocks. The index map and the bases are written once, in ``idscp_regmap_pkg``;
the fabric derives its decode from them.

``idscp_rb_status`` ports: ``clk_i``, ``rst_ni``; the register-bus responder port
``rb_req_valid_i``, ``rb_req_ready_o``, ``rb_req_i``, ``rb_rsp_valid_o``, ``rb_rsp_o``; status
inputs ``tcm_init_done_i`` and ``voter_count_i[31:0]``; cache controls ``ic_enable_o``,
``ic_invalidate_o``, ``dc_enable_o``, ``prefetch_enable_o``, ``dc_invalidate_o``.

Fabric behaviour
================

Decode and denial
-----------------

* A request goes to the block whose 4 KB window (``addr[31:12]``) holds its address; the request
  is forwarded unchanged (full address, master, hart, strobes, data).
* The fabric answers ``error = 1``, ``rdata = 0`` itself, with no block access, for:

  * an address in neither segment or in an unassigned 4 KB window of a segment (shared:
    offsets 0x5000..0xFFFF; private: 0x6000..0xFFFF);
  * a private-segment address on ``cc`` or ``cmp``; a shared-segment address on ``ccp``;
  * a write to the private segment on ``extw``, ``extr`` or ``dbg``.

* Denial uses the port a request arrives on, never the ``master`` field.

Handshake, ordering and throughput
----------------------------------

* ``<m>_req_ready_o`` comes from flops: it is high while the requester's two-entry input queue
  has room, independent of the requests and of every block input of the same cycle. A requester
  may present a request in every cycle; requests are accepted back to back.
* ``blk_req_valid_o[b]`` and ``blk_req_o[b]`` come from flops (the block's two-entry request
  queue) and are held stable until ``blk_req_ready_i[b]``. A block may hold its ready low for any
  time (back-pressure); the fabric then queues up to two requests for it and further requests
  for that block wait in the requesters' input queues. Requests to other blocks continue.
* A block gives exactly one response per accepted request, in acceptance order, one or more
  cycles after the acceptance. It may accept further requests before answering earlier ones.
* Per block, one request per cycle: round-robin arbitration (``idscp_rr_arb``) over the
  requesters whose head request goes to the block, back to back from one requester or from
  different ones. Full rate needs the block to accept every cycle and to answer within two
  cycles of acceptance (four requests per block may be granted and unanswered; with a block
  answering k > 2 cycles after acceptance the rate is 4 / (k + 2)).
* Responses are in order per requester: a requester's request goes to a block only when all its
  unanswered requests went to that same block (blocks answer in order); a request to a
  different block waits until those are answered. A denied request waits until the requester
  has no unanswered request and is then answered by the fabric.
* Responses are never back-pressured; every accepted request is answered exactly once.
* Latency with a block that accepts at once and answers in the next cycle: request accepted at
  cycle t, block request at t+2, block response at t+3, ``<m>_rsp_valid_o`` at t+4. A denied
  request (nothing outstanding) is answered at t+2.
* Reset empties every queue; no response is given for requests accepted before the reset.

Fabric microarchitecture
========================

* Input decode (before the input queue): per requester, 11 compares of ``addr[31:12]`` against
  the block bases, masked by the port's rights; the block index (OR of the hits) and a denial
  flag are stored with the request in the requester's ``idscp_fifo`` of depth 2.
* Per requester ordering state: the count of granted, unanswered requests (0..4) and their
  block. A head request is eligible for its block when the count is 0 or the block matches; a
  denied head is answered when the count is 0.
* Per block: ``idscp_rr_arb`` over the eligible requesters; the winner is pushed into the
  block's request queue (``idscp_fifo``, depth 2) and its requester index into the owner queue
  (``idscp_fifo``, depth 4) when both have room (both readies from flops, so no block input is on
  the grant path). The owner queue's head routes the block's next response; each response pops
  it.
* Responses: per requester an AND-OR select over the blocks whose owner head is the requester
  (at most one, by the ordering rule) or the denial, into the requester's response register.
* Timing: the longest paths are flop to flop: input-queue head, eligibility compare, 6-way
  round-robin grant, 6:1 request multiplexer into the block queue, and the pop of the granted
  input queue (OR over 11 blocks). The address decode sits between the requester inputs and the
  input queue.
* Cost per block: two request entries (about 75 bits each) and four 3-bit owner entries; per
  requester two entries of about 80 bits.

Status and control block (``idscp_rb_status``)
==============================================

Block ``BLK_STATUS`` of the shared segment; registers, offsets and access rules are in the
register chapter (status and control). Behaviour:

* ``rb_req_ready_o`` is constantly 1; each accepted request is answered in the next cycle from
  flops. Only ``addr[11:2]`` is decoded (the fabric decoded the block); unassigned offsets answer
  ``error = 1``, ``rdata = 0``; writes answer ``rdata = 0``.
* Every writable field is in byte 0: a write changes fields only with ``strb[0]``. Writes from
  ``RB_MST_CMP`` (compute harts) change nothing and answer without error (read only for them).
  Writes to TCM and VOTER are ignored without error.
* ``IC_CTRL[1]`` and ``DC_CTRL[2]`` are commands: a write with the bit set pulses
  ``ic_invalidate_o`` or ``dc_invalidate_o`` for one cycle, in the cycle after the write's
  acceptance; the bits read 0. Back-to-back command writes give one pulse each.
* ``ic_enable_o``, ``dc_enable_o`` and ``prefetch_enable_o`` come from flops (reset 1) and change
  in the cycle after the write's acceptance. ``tcm_init_done_i`` and ``voter_count_i`` are read in
  the acceptance cycle.

Verification status
===================

Tests of record (``make test TESTS="rb_fabric rb_status"``, Verilator 5.052 with assertions, seed
1, both configurations): pass.

* ``dv/unit/rb_fabric``: six requesters with random requests (several in a row without waiting),
  every block, holes and outside addresses, random master field; eleven block models with random
  back-pressure, a random number of requests held (1..6) and random in-order answer latency
  (1..8); expected responses from a queue per requester filled from the bench's reference decode
  and answer function; checks of routing, denial, stability until ready, order per requester,
  readies and block valids independent of the inputs of the same cycle, latency (t+2, t+4,
  denial t+2), reset under traffic. Measured requests per cycle per block, with blocks that never
  back-pressure: one requester to one block 1.000; five requesters to one block 1.000 (latency 1);
  five requesters to one block with latency 1..3: 0.859; six requesters to six blocks 1.000 each;
  six requesters to two blocks 1.000 each (latency 1..2).
* ``dv/unit/rb_status``: reset values, directed commands, compute and strobe rules, 20,000 random
  accesses from every master against a register model, reset under traffic.
* Lint (Verilator ``-Wall``, slang) and Yosys ``check -assert`` of ``idscp_rb_fabric`` and
  ``idscp_rb_status`` in both configurations; Verible format.

``make synth SYNTH_TOP=idscp_rb_fabric`` (server-main, the fabric alone, before placement, slow
corner): 19,425 cells, worst setup slack 1,276.09 ps (debug requester input to its input queue),
worst register-to-register slack 1,718.34 ps at 2,500 ps.

The fabric runs inside the complex in every top-level test. Not run: formal proofs of the
fabric; synthesis timing inside the complex.
