==========================
Register bus fabric
==========================

The folder ``rtl/regbus`` holds ``idscp_rb_fabric``, which connects six register-bus requesters
to the eleven 4 KB register blocks of the shared and the private register segments, and
``idscp_rb_stub``, a responder that answers every request with an error (used at the top level
for blocks that are not present). Both take ``parameter idscp_cfg_pkg::cfg_t Cfg``. Requests and
responses are ``rb_req_t`` and ``rb_rsp_t`` of ``idscp_pkg``.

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

Responder ports (fabric is the requester), for ``<s>`` in ``intc``, ``timer``, ``emu``,
``status``, ``heartbeat`` (shared segment) and ``runctl``, ``wdt``, ``ctq``, ``tcmcfg``,
``segment``, ``inject`` (private segment): ``<s>_req_valid_o``, ``<s>_req_ready_i``,
``<s>_req_o``, ``<s>_rsp_valid_i``, ``<s>_rsp_i``. Block bases are those of
``idscp_regmap_pkg`` (``IntcBase`` ... ``HeartbeatBase``, ``RunctlBase`` ... ``InjectBase``).

``idscp_rb_stub`` ports: ``clk_i``, ``rst_ni``, ``rb_req_valid_i``, ``rb_req_ready_o``,
``rb_req_i``, ``rb_rsp_valid_o``, ``rb_rsp_o``.

Behaviour
=========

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

Handshake, ordering and latency
-------------------------------

* Each requester has at most one request in the fabric: ``<m>_req_ready_o`` is low from the
  acceptance of a request until the cycle after its response was delivered.
  ``<m>_req_ready_o`` depends combinationally on the requests (decode and arbitration) but not on
  any responder input.
* Exactly one response per accepted request, hence in order per requester.
* Each block has at most one request outstanding. The request towards a block is driven from
  registers and held stable until ``<s>_req_ready_i``. Arbitration per block is round-robin over
  the six requesters (``idscp_rr_arb``).
* A block must give exactly one response per accepted request, one or more cycles after the
  acceptance.
* Latency with a block that accepts at once and answers in the next cycle: request accepted at
  cycle t, block request at t+1, block response at t+2, ``<m>_rsp_valid_o`` at t+3. A denied
  request is answered at t+1. A requester can issue again in the cycle its response is valid.

``idscp_rb_stub``: ``rb_req_ready_o`` is 1; every accepted request is answered in the next cycle
with ``error = 1``, ``rdata = 0``.

Microarchitecture
=================

* Decode: per requester, 11 compares of ``addr[31:12]`` against the block bases, masked by the
  port's rights; no hit means denial. The denial response is registered (t+1).
* Per block: ``idscp_rr_arb`` over the requesters that are free (no request in the fabric) and
  decode to the block; when the block is free (no request held, none outstanding) the winner is
  loaded into the block's request register (valid and payload stable until ready). After the
  handshake the block is busy until its response, which is registered into the owner's
  response register.
* ``<m>_req_ready_o`` = free and (denied or loaded this cycle): a combinational path from the
  requests through decode and arbitration, no responder input on it.
* Throughput: one request per block every three cycles, one per requester every three cycles
  (a block answering in the next cycle). Register accesses are not throughput-critical.

Verification status
===================

Scratch bench (designer's, Verilator with assertions): six random requesters, ten random
responder models (random ready, latency 1..5, answer derived from the address), one
``idscp_rb_stub``; checks routing, denials (holes, private from cc/cmp, shared from ccp, private
writes from ext/dbg), the answer and its order per requester. Two seeds, about 20,000 requests
each: pass. Verilator ``-Wall``, slang, Yosys ``check -assert`` and Verible: clean.
