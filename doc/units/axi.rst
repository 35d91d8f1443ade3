===================================
AXI manager and AXI subordinate
===================================

The folder ``rtl/axi`` holds the two bus ports of the complex towards the SoC:

* ``idscp_axim_top``: AXI4 manager, 64-bit data, 40-bit address, shared by the memory-port
  sources (control-core fetch and data, I-cache, D-cache, store buffer, compute uncached access,
  debug system bus, and with ``Cfg.trace`` the trace unit's system-memory sink,
  ``MEM_SRC_TRACE``), with the segment-table register block.
* ``idscp_axis_top``: AXI4 subordinate, 32-bit data, 32-bit address, used by the SoC for boot
  loading of the TCMs and for register access, with its own register block (boot release).

Both take ``parameter idscp_cfg_pkg::cfg_t Cfg`` and check ``cfg_check(Cfg)`` at elaboration. Both
run in ``clk_core`` and reset with ``rst_ni`` (active low, asynchronous). Channel structs are those
of ``idscp_axi_pkg``; memory-port, TCM-port, register-bus and error-event structs are those of
``idscp_pkg``.

AXI manager: interface
======================

========================== ====== ======================== =========================================
port                       dir    type                     function
========================== ====== ======================== =========================================
``clk_i``, ``rst_ni``      in     logic                    clock, asynchronous active-low reset
``req_valid_i``            in     ``[NumMemSrcs-1:0]``     request valid, index = ``mem_src_e`` value
``req_ready_o``            out    ``[NumMemSrcs-1:0]``     request accepted (valid and ready high)
``req_i``                  in     ``mem_req_t [7-1:0]``    request of each source
``rsp_valid_o``            out    ``[NumMemSrcs-1:0]``     response valid (one cycle per beat)
``rsp_o``                  out    ``mem_rsp_t [7-1:0]``    response to each source
``rb_req_valid_i`` ...     in/out register-bus responder   segment-table block (``SegmentBase``),
``rb_rsp_o``                                               addr[11:0] used
``seg_attr_o``             out    ``seg_attr_t [15:0]``    segment table, to the compute core
``m_aw_*`` ... ``m_r_*``          AXI4 manager channels    ``axim_ax_t``, ``axim_w_t``,
                                                           ``axim_b_t``, ``axim_r_t``
``err_o``                  out    ``err_event_t``          bus error event to the EMU
========================== ====== ======================== =========================================

The register-bus port is ``rb_req_valid_i``, ``rb_req_ready_o``, ``rb_req_i``, ``rb_rsp_valid_o``,
``rb_rsp_o``. The AXI port is ``m_aw_valid_o``, ``m_aw_ready_i``, ``m_aw_o``, ``m_w_valid_o``,
``m_w_ready_i``, ``m_w_o``, ``m_b_valid_i``, ``m_b_ready_o``, ``m_b_i``, ``m_ar_valid_o``,
``m_ar_ready_i``, ``m_ar_o``, ``m_r_valid_i``, ``m_r_ready_o``, ``m_r_i``.

Memory-port handshake
---------------------

* A request is accepted in the cycle ``req_valid_i[s]`` and ``req_ready_o[s]`` are both high. A
  source keeps valid and the request stable until it is accepted.
* ``req_ready_o[s]`` may depend combinationally on ``req_valid_i`` and ``req_i`` of all sources
  (arbitration and the same-ID check below), never on an AXI ``*ready`` or ``*valid`` input.
* Responses are never back-pressured: a source accepts ``rsp_valid_o[s]`` in any cycle. Several
  sources may receive a response in the same cycle; one source receives at most one per cycle.
* Every accepted request receives exactly one completion: a read receives one beat (single) or
  four beats (burst) with ``last`` on the final one, or a shortened completion on error (below);
  a write receives one acknowledge with ``write = 1`` and ``last = 1``. The response carries the
  request's ``src``, ``hart``, ``epoch`` and ``tag``.
* Responses of different requests of one source may return in any order (they are told apart by
  ``tag``); the beats of one burst return in AXI order (critical doubleword first).
* The manager delivers responses regardless of epoch; a source drops responses whose epoch is
  stale.
* ``mem_req_t.excl`` marks an exclusive access (AxLOCK = 1, section Exclusive accesses below).
  ``mem_rsp_t.exokay`` is 1 when the R beat or the B of the request carried EXOKAY; it is 0 for
  OKAY, for every error (``error = 1``) and for the local completions (denial, time-out). A
  source reads ``exokay`` only for its exclusive requests. With ``Cfg.axi_exclusive`` = 0 the
  manager ignores ``excl`` (AxLOCK stays 0) and ``exokay`` is constantly 0.

AXI manager: behaviour
======================

Transactions
------------

* Address: ``{seg_attr[addr[31:28]].axi_base, addr[27:0]}`` (40 bits).
* ID: ``{src, hart, epoch, tag}`` (``AxiIdW`` = 10 bits, ``src`` in the top 3 bits).
* Reads with ``burst = 1``: ``len = 3``, ``size = 3``, ``burst = WRAP``, address aligned down to
  8 bytes (the critical doubleword). Reads with ``burst = 0``: ``len = 0``, ``size`` = the
  request's size, ``burst = INCR``, the request's address unchanged.
* Writes with ``burst = 0``: ``len = 0``, ``size`` = the request's size, ``INCR``, the request's
  address; one W beat with ``data = wdata``, ``strb = wstrb``, ``last = 1``, ``user = wuser``. AW
  and W enter their channels in the same cycle and are then handshaken independently: W may be
  presented before, with or after AW on the bus (AXI4 allows either order; the manager never waits
  for one before presenting the other, so no deadlock with a subordinate that waits for AW first).
* Write-back bursts (``Cfg.wb_dcache`` = 1, D-cache source ``MEM_SRC_DC`` only): a request with
  ``write = 1`` and ``burst = 1`` is the first of four beats of one write burst of a 32-byte line:
  AW ``len = 3``, ``size = 3``, ``burst = INCR``, the line-aligned address (the request's address
  with bits [4:0] cleared); the source presents the four beats as four consecutive requests on its
  port, each with ``write = 1``, ``burst = 1``, the same ID and address, its beat's ``wdata``,
  ``wstrb`` (a beat may have no strobe set) and ``wuser``. The first beat is accepted under the
  usual rules (slot, same-ID rule, denial) and enters AW and W; the three following beats enter W
  only, with ``last`` on the fourth. From the first beat's acceptance to the fourth's, only the
  D-cache source is accepted (no other W beat can interleave, as AXI4 requires); the three later
  beats take no slot and skip the same-ID check. A denied burst (``cmp_enable = 0``) is completed
  locally with an error acknowledge; its later beats are accepted and dropped. The burst receives
  one acknowledge (B), delivered only after its fourth beat has been accepted, a local one
  (denial, time-out) included: an AXI B follows the last W beat (AMBA AXI, A3.3.1), and the
  D-cache frees the eviction-buffer entry that holds the line's beats at the acknowledge. With
  ``Cfg.wb_dcache`` = 0 ``burst = 1`` with ``write = 1`` does not occur (asserted).
* ``WUSER`` (``axim_w_t.user``, one bit): poison of the beat, the request's ``wuser``. Only the
  eviction buffer sets it (a beat with an uncorrectable word of a dirty line); every other write
  beat, and every beat without ``Cfg.wb_dcache``, has ``WUSER`` = 0. A subordinate that does not
  implement WUSER ignores it: the beat's data is then written as sent (the D-cache has logged the
  uncorrectable word).
* ``AxCACHE``: device segment ``4'b0000``; otherwise an exclusive access (AxLOCK = 1)
  ``4'b0010`` (normal non-cacheable non-bufferable, section Exclusive accesses); otherwise
  cacheable segment ``4'b1111``; otherwise ``4'b0011`` (normal non-cacheable bufferable). Device
  takes precedence when both bits are set.
* ``AxPROT = {instr, 1'b0, privileged}`` (secure). ``AxLOCK = excl`` (0 with
  ``Cfg.axi_exclusive`` = 0), ``AxQOS = 0``.
* ``m_r_ready_o`` and ``m_b_ready_o`` are constantly 1: every response is consumed in the cycle
  it arrives (sources never back-pressure, and write acknowledges are held in the transaction
  table, which has room for every outstanding write). They are 1 in reset as well (AMBA AXI,
  A3.1.2, constrains only the valids in reset); AR and AW are presented only from the manager's
  register slices, which are empty in reset. The reset empties the transaction table and the
  timed-out ID table: the manager keeps no record of the transactions it had outstanding when
  ``rst_ni`` fell. A response that arrives while ``rst_ni`` is low is consumed and dropped; one
  that arrives after the release is taken for the transaction of the same ID that the manager has
  outstanding then, if any (the sources start from the same IDs after a reset), and a write burst
  whose W beats the reset cut short stays open in the interconnect. AXI has one reset for both
  sides of an interface (A3.1.2): the SoC resets or drains its side of the manager port with
  ``rst_core_ni``, so that no response of a transaction from before the reset arrives after the
  release.

Outstanding transactions and ordering
-------------------------------------

* At most ``Cfg.axi_outstanding`` (8) transactions are outstanding, reads and writes together,
  plus up to ``Cfg.axi_outstanding`` timed-out transactions whose late response has not arrived
  (below). Each accepted request occupies one slot of the transaction table from acceptance until
  its completion is delivered and its AXI response (if any) has arrived or timed out; no request
  is accepted while all slots are busy (the free-slot mask is the credit counter).
* Same-ID rule: a request whose ID equals the ID of a busy slot or of an entry of the timed-out
  ID table is not accepted until that slot frees or that entry clears (AXI returns same-ID
  responses in order, and responses are looked up by ID). Other sources are not blocked by such
  a request. Sources use distinct tags for concurrent requests, so this rule normally stalls only
  a request that reuses the ID of a timed-out one.
* Arbitration: ``idscp_starve_arb`` over three requesters, control-core fetch (highest), control-
  core data, and the group of the other sources (five; six with ``Cfg.trace``, the trace source
  last); inside the group round-robin
  (``idscp_rr_arb``). A source takes part in a cycle (is a candidate) when it is valid, no busy
  slot or timed-out entry has its ID, a slot is free and the issue register is free (or the
  request is denied). Control-core data and the group have wait counters: a counter counts the
  consecutive candidate cycles without acceptance and clears on acceptance or in a cycle without
  candidate. After 8 (``StarveLimit``) such cycles the requester's starved flag (a register) is
  set; while a flag is set only the lowest flagged requester can be accepted, and nothing is
  accepted in a cycle in which it is no candidate (its counter then restarts). Without a flag
  the lowest-index candidate wins. Hence control-core data is accepted after at most 8 waiting
  candidate cycles, the group after at most 9 and control-core fetch after at most 2 (the bound
  L + m of ``idscp_starve_arb`` with L = 8, m = 0 and 1 counted requesters before it; fetch:
  the two counted requesters). Inside the group a source is served within five group grants
  (six with ``Cfg.trace``). Without ``Cfg.trace`` the trace source is tied off at the top level
  and is not part of the group, so the arbitration is the same as without the source.

Exclusive accesses
------------------

The AMBA AXI protocol specification, section A7.2, defines an exclusive access as an exclusive
read followed by an exclusive write with the same ID, address, size and length. The manager
forms both like any other single-beat request and only carries the lock bit and the response:

* Only the compute uncached port (``MEM_SRC_UNC``) sends exclusive accesses (load-store unit,
  D-cache chapter, Exclusive accesses). Each is a single beat (``burst = 0``, ``len = 0``,
  INCR), ``size = 2`` (one word), at a naturally aligned word address; the write has one W beat
  whose strobes are the word's four lanes. The read and the write of a pair carry the same ID
  ``{MEM_SRC_UNC, hart, epoch, 0}``: the port has one request outstanding, and the hart's epoch
  cannot change inside a pair without cancelling it.
* AxLOCK = 1 on AR (exclusive read) or AW (exclusive write). Arbitration, the same-ID rule, the
  transaction table, the time-out and the timed-out ID table treat exclusive accesses like any
  other request.
* AxCACHE of an exclusive access by segment kind. Section A7.2.4 requires that the AxCACHE value
  of an exclusive access guarantees that the subordinate that monitors it sees the transaction
  (for example, it must not indicate a cacheable transaction); the manager therefore never marks
  an exclusive access cacheable or bufferable:

  ======================= ============================ ===========================================
  segment kind            AxCACHE of AR and AW         reason
  ======================= ============================ ===========================================
  device (``device`` = 1, ``4'b0000`` device           as every device access: no buffering, the
  any ``cacheable``)      non-bufferable               response comes from the final destination
  cacheable normal        ``4'b0010`` normal           not ``4'b1111``: a system cache between the
  (``cacheable`` = 1)     non-cacheable non-bufferable manager and the memory could serve the read
                                                       or absorb the write unseen by the monitor
  non-cacheable normal    ``4'b0010`` normal           not ``4'b0011``: a bufferable write may be
  (both bits 0)           non-cacheable non-bufferable acknowledged by an intermediate buffer; the
                                                       exclusive write's EXOKAY or OKAY must come
                                                       from the monitor at the final destination
  ======================= ============================ ===========================================

* AxPROT of an exclusive access is ``3'b001`` on AR and AW (data access, secure, privileged): the
  formation of every request, ``{instr, 1'b0, privileged}``, with ``instr`` = 0 and
  ``privileged`` = 1 on every request of the uncached port. The read and the write of a pair
  therefore carry the same AxCACHE and AxPROT, unless software rewrites the segment's ``device``
  bit between them; software changes a segment entry only while no hart has an exclusive
  sequence to that segment.
* RRESP or BRESP EXOKAY: delivered with ``exokay = 1``, ``error = 0``, ``poison = RUSER`` (read).
  OKAY: ``exokay = 0``, ``error = 0``. SLVERR and DECERR: ``error = 1`` and a logged bus error
  exactly as for a normal access (below). No event is raised for OKAY or EXOKAY by the manager;
  the load-store unit raises causes 6 and 7 of the table below.
* Simulation assertions check that an exclusive request is a single word beat from the uncached
  port (no other source sets ``excl``), that an exclusive write is accepted only after an
  exclusive read with the same ID and address (the size is always one word), with no other
  exclusive request of that ID in between, and that an exclusive AR or AW leaves the issue
  register with AxCACHE[3:2] = 0 and AxCACHE[0] = 0. The load-store unit checks in addition that
  the read was answered EXOKAY and that a hart has at most one exclusive access outstanding per
  epoch.

Errors, poison and denial
-------------------------

* ``RRESP`` SLVERR or DECERR: the beat is delivered with ``error = 1`` and ``poison = 1``.
  ``RUSER = 1`` (poison) with OKAY: the beat is delivered with ``poison = 1``, ``error = 0``, and
  no error event is raised (the poison was logged where it was detected).
* ``BRESP`` SLVERR or DECERR: the acknowledge carries ``error = 1``.
* Compute sources (IC, DC, SB, UNC) addressing a segment whose ``cmp_enable`` is 0: no AXI
  transaction; the request is completed locally with ``error = 1`` (reads: one beat with
  ``last = 1``, ``poison = 1``, ``rdata = 0``). Control core and debug are not checked.
* Error event ``err_o`` (one cycle, ``valid = 1``): ``src = ERR_SRC_AXI``,
  ``sev`` (below), ``hart`` and ``addr`` (32-bit internal address) of the request, and the
  syndrome:

  ============= ===========================================================================
  syndrome bits field
  ============= ===========================================================================
  [2:0]         cause: 1 SLVERR (``RRESP`` or ``BRESP``), 2 DECERR, 3 response time-out,
                4 segment denied (compute source, ``cmp_enable = 0``), 5 response time-out
                with the timed-out ID table full
  [3]           1 write, 0 read
  [6:4]         source (``mem_src_e``), the ID's bits [9:7]
  [8:7]         cause 5: the ID's tag (bits [1:0]); otherwise 0
  [10:9]        cause 5: the ID's epoch (bits [3:2]); otherwise 0
  [15:11]       0
  ============= ===========================================================================

  Two further causes of this table are raised by the load-store unit (D-cache chapter,
  Exclusive accesses), with ``src = ERR_SRC_AXI`` on the D-cache's event port
  (``ERR_PORT_DC``), ``sev = SEV_UNCORRECTED``, the hart and the access address: cause 6, an
  exclusive read answered OKAY (the subordinate does not support exclusive accesses at that
  address; bit 3 = 0), and cause 7, an AMO whose exclusive write was answered OKAY at each of
  its attempts (bit 3 = 1); bits [6:4] are ``MEM_SRC_UNC`` for both.

  Causes 1 to 4 have ``sev = SEV_UNCORRECTED`` (the error is contained: the requester receives
  ``error = 1``); cause 5 has ``sev = SEV_FATAL`` (the manager can no longer remember the ID,
  see the time-out table below). With cause 5 the event's
  ``hart`` field and syndrome bits [10:4] give the whole AXI ID. The events enter the error
  management unit at port ``ERR_PORT_AXIM``.

  At most one uncorrected event per transaction (a burst with several error beats logs once; a
  read that logged an error beat and then times out logs only the first). A time-out with the
  table full raises exactly one cause-5 event, also when the transaction had logged an error
  beat before. Events are serialised; when two occur in the same cycle one waits (a delayed event
  is never lost). A late response dropped after a time-out raises no event.

Response timeout
----------------

* Register ``TIMEOUT`` (offset 0x100 of the segment-table block), bits [23:0], reset
  ``0x0000_1000``; 0 disables the timeout.
* Each slot counts cycles from the acceptance of its request. When the count reaches
  ``TIMEOUT`` before the transaction's final AXI response (last R beat, or B) arrives, the
  request is completed with ``error = 1``: a read receives every beat that has not arrived (four
  for a refill burst, one for a single read, minus the beats already delivered), each with
  ``error = 1``, ``poison = 1``, ``rdata = 0``, the final one with ``last = 1``; a write receives
  an acknowledge with ``error = 1``; an error event with cause 3 is raised. One slot times out
  per cycle (the lowest index first); the completion beats are delivered one per cycle by the
  completion pick. Without competing completions the first beat reaches the source
  ``TIMEOUT + 3`` cycles after acceptance (later by one cycle for each slot that times out
  before it in the same cycle, and while other completions or R beats to the same source win);
  the acknowledge of a write-back burst comes two cycles after its fourth beat's acceptance at
  the earliest.
* At the time-out the slot's ID and direction move into the timed-out ID table
  (``Cfg.axi_outstanding`` entries) and the slot frees as soon as its error completion is
  delivered: a subordinate that does not answer no longer holds a slot. Every late R beat and the
  late B of a table entry are consumed and dropped (whether or not the epoch changed), never
  delivered; the final one (R with ``RLAST``, or B) clears the entry.
* ID reuse: while an ID is in the table or in a held slot (below) a request with that ID is
  not accepted (same-ID rule), because the interconnect may still return the late response for
  it and AXI could not tell the two apart. An ID therefore stays blocked until the late response
  arrives or firmware retires the table (below). Requests with other IDs (another tag or epoch,
  another source) are served normally.
* Blocked request: a request whose ID is blocked stays presented at its source's port and is
  not accepted; it takes no slot and is not sent, refused or timed out. It is a candidate again
  in the cycle after its ID leaves the table or its held slot frees (the final late response,
  or the retire command), whether or not the table is full. Its source's later requests wait
  behind it (one request port per source); other sources are not held by it.
* Table full: the table has ``Cfg.axi_outstanding`` (8) entries. A time-out that finds every
  entry valid (the AND of the entries' valid flops) keeps its slot, which becomes held: its
  error completion is delivered as for every time-out, the slot drops the late responses of its
  ID itself, and it frees with the final late response or the retire command. The time-out raises one fatal
  event (cause 5, with the ID) instead of the cause-3 event. Requests whose IDs are not blocked
  keep being accepted while a slot is free; every time-out with the table full holds one slot,
  so after eight of them (sixteen transactions to subordinates that never answer: eight in the
  table, eight in held slots) no slot is free and no request is accepted until a late response
  arrives or firmware retires the table. The manager never reaches that state without having
  raised eight fatal events.
* Retire command: a write of 1 to bit 0 (strobe 0) of ``XTAB`` (offset 0x104 of the
  segment-table block), after the SoC has reset the path to the subordinates that do not
  answer. Written in cycle t (accepted), it takes effect at the edge that ends cycle t+1: every
  table entry becomes free and every held slot stops waiting (it frees once its error completion
  has been delivered). Its IDs are accepted again from cycle t+2. A time-out in cycle t+1
  enters the table (or holds its slot) after the retire and is not retired. A late response of
  a retired ID that still arrives matches no slot or entry and is dropped; if a new transaction
  with the same ID is outstanding it would receive it, so the command is for paths that the SoC
  has reset (a simulation assertion flags a response that matches nothing).
* A response arriving in the same cycle as the time-out wins (normal completion); an R beat that
  is not the last one arriving in that cycle is delivered, and the time-out completes the
  remaining beats.

Segment-table register block
----------------------------

============ ============ ================ ==================================================
register     offset       reset            fields
============ ============ ================ ==================================================
SEG[i]       0x000 + 4i   ``i | 1 << 17``  [11:0] AXI address bits [39:28], [16] cacheable,
                                           [17] device, [18] compute access enable,
                                           [19] exclusive-capable (``Cfg.axi_exclusive``;
                                           else reads 0 and ignores writes)
                                           [20] write-back (``Cfg.wb_dcache``; else reads
                                           0 and ignores writes; D-cache chapter)
TIMEOUT      0x100        ``0x0000_1000``  [23:0] response timeout in cycles, 0 = off
XTAB         0x104        0                read: [4:0] entries of the timed-out ID table in
                                           use, [8] table full, [20:16] held slots (timed
                                           out with the table full, still waiting);
                                           write: [0] = 1 (strobe 0) retires every entry
                                           and every held slot; other bits ignored
============ ============ ================ ==================================================

* Byte strobes are honoured; bits outside the fields read 0 and ignore writes.
* Any other offset answers ``error = 1``, ``rdata = 0``; a write there changes nothing.
* ``rb_req_ready_o`` is constantly 1; the response is valid in the cycle after acceptance.
* XTAB reads the table's state of the cycle of acceptance (from flops); the read value of a
  retire write is 0.
* ``seg_attr_o`` shows the table; a write accepted in cycle t shows on ``seg_attr_o`` at t+1.
  The compute-enable check uses the table at a request's acceptance, the address extension and
  AxCACHE use it one cycle later (issue register); software changes a segment's mapping only
  while no request to it is in flight (a ``FENCE`` and a read back of the entry suffice).

Latency (no back-pressure): a request accepted in cycle t presents AR or AW/W at cycle t+2; an R
beat or B arriving at cycle u is delivered on ``rsp_*`` at cycle u+2 (B: u+2 at the earliest).

AXI subordinate: interface
==========================

========================== ====== ======================== =========================================
port                       dir    type                     function
========================== ====== ======================== =========================================
``clk_i``, ``rst_ni``      in     logic                    clock, asynchronous active-low reset
``s_aw_*`` ... ``s_r_*``          AXI4 subordinate         ``axis_ax_t``, ``axis_w_t``, ``axis_b_t``,
                                  channels                 ``axis_r_t``
``tcmw_req_*``             out/in TCM requester (write)    ``tcm_req_t`` / ``tcm_rsp_t``
``tcmw_rsp_*``
``tcmr_req_*``             out/in TCM requester (read)     ``tcm_req_t`` / ``tcm_rsp_t``
``tcmr_rsp_*``
``rbw_req_*``              out/in register-bus requester   ``rb_req_t`` / ``rb_rsp_t``
``rbw_rsp_*``                     (write)
``rbr_req_*``              out/in register-bus requester   ``rb_req_t`` / ``rb_rsp_t``
``rbr_rsp_*``                     (read)
``boot_hold_i``            in     logic                    boot-hold strap (read in BOOT_CTRL[1])
``boot_release_o``         out    logic                    BOOT_CTRL[0]: release the control core
``err_o``                  out    ``err_event_t``          error event (``ERR_SRC_AXIS``) to the EMU
========================== ====== ======================== =========================================

AXI port names: ``s_aw_valid_i``, ``s_aw_ready_o``, ``s_aw_i``, ``s_w_valid_i``, ``s_w_ready_o``,
``s_w_i``, ``s_b_valid_o``, ``s_b_ready_i``, ``s_b_o``, ``s_ar_valid_i``, ``s_ar_ready_o``,
``s_ar_i``, ``s_r_valid_o``, ``s_r_ready_i``, ``s_r_o``. Requester ports follow
``<p>_req_valid_o``, ``<p>_req_ready_i``, ``<p>_req_o``, ``<p>_rsp_valid_i``, ``<p>_rsp_i``.

AXI subordinate: behaviour
==========================

* Bursts: INCR (1..256 beats), WRAP (2, 4, 8, 16 beats, start aligned to the size), FIXED
  (1..16 beats); sizes 0..2 (1, 2, 4 bytes); any write strobes; unaligned INCR/FIXED start
  addresses (the first beat uses the given address, later INCR beats the next size-aligned
  addresses, as AXI4 defines). A burst stays inside one 4 KB page (AXI4 rule), so it decodes
  to one region, decoded once from its start address with ``decode_region``.
* Each beat is one access:

  ================== ==============================================================
  region             access per beat
  ================== ==============================================================
  ITCM, DTCM         TCM port (``tcmw`` for writes, ``tcmr`` for reads):
                     ``master = TCM_MST_EXT``, ``hart = 0``, ``addr`` = beat address
                     with ``addr[1:0] = 0``, writes ``op = TCM_OP_WRITE``,
                     ``wdata = {WDATA, WDATA}``, ``be = WSTRB << 4 * addr[2]``;
                     reads ``op = TCM_OP_READ``, ``be = 4'hF << 4 * addr[2]``;
                     read data is the half selected by ``addr[2]``
  SHARED, PRIVATE    register bus (``rbw`` / ``rbr``): ``master = RB_MST_EXT``,
                     ``hart = 0``, ``addr`` = beat address with ``addr[1:0] = 0``,
                     ``strb = WSTRB`` (reads ``4'hF``), ``wdata = WDATA``
  AXIS block         own registers (BOOT_CTRL), no external access
  anything else      DECERR, no access
  ================== ==============================================================

* Responses: SLVERR when a TCM response has ``error`` or ``poison``, a register-bus response has
  ``error`` (the fabric denies writes to the private segment and answers holes inside a segment
  with an error), or an AXIS-block offset other than BOOT_CTRL is accessed; DECERR for the
  regions above; else OKAY. Read data of an errored beat is 0 for DECERR and as returned
  otherwise. A write burst's B carries the worst response over its beats (DECERR > SLVERR >
  OKAY) and is sent after the response of its last beat. Every beat of a burst is performed,
  also after an error.
* BOOT_CTRL (``AxisRegBase + 0x000``): bit 0 release (reset 0, writing 1 with ``WSTRB[0]`` sets
  it, writing 0 has no effect, cleared only by reset), bit 1 the ``boot_hold_i`` strap (read
  only); other bits read 0.
* Reads and writes proceed independently and concurrently (separate engines and ports); no
  ordering is kept between the read and the write channel. Beats of one channel are performed
  and answered in order; R beats return in AR order (all IDs in order), B in AW order.
* Throughput: one beat per cycle for TCM bursts on either channel when the TCM grants every
  cycle and the host does not back-pressure; register-bus beats are limited by the fabric.
  Before switching between the TCM, the register bus and local (AXIS/DECERR) beats an engine
  waits until the beats in flight have answered, so responses stay in order.
* Protocol assumptions, checked by assertions: size <= 2, WRAP length 2/4/8/16 with an aligned
  start, no burst crossing 4 KB, WLAST on the last beat only.
* Reset: ``s_aw_ready_o``, ``s_w_ready_o`` and ``s_ar_ready_o`` are low while ``rst_ni`` is low
  and in the first cycle after its release. A port gate (a flop reset by ``rst_ni``) is set at
  the first rising edge after the release, when the register slices have left reset; the three
  readies are gated with it, and so are the valids into the slices, so no beat is taken or half
  taken before it. A request presented earlier waits for its ready (AMBA AXI, A3.1.2, allows a
  manager to raise ARVALID, AWVALID and WVALID from the first rising edge after the reset) and
  is answered like any other. ``s_b_valid_o`` and ``s_r_valid_o`` are low until a request has
  been accepted. Assertions check that no ready is high before the gate opens, in reset as
  well. At the top level the internal reset is released two edges after ``rst_core_ni`` rises
  (integration chapter, reset sequence): with C the first rising ``clk_core`` edge after
  ``rst_core_ni`` rises, the gate opens at edge C+2 and the first handshake completes at edge
  C+3 at the earliest.

Error events
------------

* A TCM response with ``poison`` (uncorrectable data) is answered with SLVERR on R (and on B for
  a write whose TCM response carries poison), never with OKAY.
* The first SLVERR beat of each burst raises one event on ``err_o``; later SLVERR beats of the
  same burst raise none. DECERR beats (holes: addresses outside the TCMs, the register segments
  and the own block) raise no event: the decode error is returned to the SoC, which owns its
  address map. OKAY beats raise none.
* Event fields: ``src = ERR_SRC_AXIS``, ``hart = 0``, ``addr`` = the AXI address of the beat
  (as computed by the burst rules, not aligned), and:

  ============= ===========================================================================
  syndrome bits field
  ============= ===========================================================================
  [2:0]         cause: 1 TCM access error (firewall or outside the configured TCM),
                2 TCM poison, 3 register-bus error (denied access, unassigned block or
                register), 4 unassigned offset of the own block
  [3]           1 write channel, 0 read channel
  [7:4]         AXI ID of the burst
  [8]           a later event of the same channel was dropped while this one waited
  [15:9]        0
  ============= ===========================================================================

  A TCM response with both ``error`` and ``poison`` reports cause 1.
* Severity: ``SEV_DEFERRED`` for cause 2 (the data is marked bad; the SoC received SLVERR and
  decides), ``SEV_UNCORRECTED`` for causes 1, 3 and 4 (contained: the access was refused or not
  performed and the SoC received SLVERR).
* Each engine's event enters a one-entry pending register of ``idscp_axis_top``; ``err_o`` is a
  register that takes one pending event per cycle, alternating between the engines when both
  wait. An engine event that finds its pending register occupied and not leaving is dropped, and
  syndrome bit 8 of the waiting event is set. Latency: the SLVERR response at the engine in cycle
  u, the event on ``err_o`` at u+2 (u+3 when the other engine's event goes first). Events of one
  channel leave in beat order.

Latency: AR accepted at cycle t, first TCM read request at t+2 at the earliest (later while the
previous burst is still issuing); an R beat is valid three cycles after its TCM grant; B is valid
three cycles after the grant of the burst's last TCM beat.

AXI manager: microarchitecture
==============================

Files: ``idscp_axim_top`` (arbitration, issue register, AXI request formation, register slices),
``idscp_axim_txn`` (transaction table, response path, timeouts, error events),
``idscp_axim_segtab`` (register block).

* Acceptance (cycle t): per source the ID is formed and compared with the IDs of all busy slots
  (7 x 8 comparators of 10 bits), the compute-enable bit is read from the segment table, then
  ``idscp_starve_arb`` (3 requesters) and ``idscp_rr_arb`` (5) pick one source; the acceptance is
  the starvation arbiter's grant (a flagged requester that is no candidate blocks the cycle).
  Control-core fetch's grant is its candidate bit and no starved flag. The request goes
  into the issue register and takes the lowest free slot (priority encoder on the registered busy
  mask). ``req_ready_o`` therefore depends on the requests and on flops only.
* Issue (t+1): segment lookup (16:1 mux), AR or AW/W formation, push into ``idscp_fifo`` slices of
  depth 2 (ready from flops; one push and one pop per cycle). AXI outputs come from the slices.
* Responses: R and B are registered on arrival; the table is looked up by ID (8 comparators),
  the beat is delivered from a register one cycle later. B results, timeouts and denials are
  queued in the slot (``pend``) and delivered by ``idscp_rr_arb`` over slots; a queued completion
  waits while an R beat goes to the same source or while the R beat raises an error event, and
  the completion of the open write-back burst (in the slot its first beat took, a register)
  waits until its fourth beat has been accepted. ``rsp_o[s]`` is a 2:1 mux of the two response registers with a registered select.
* EXOKAY: an R beat's is delivered from the R register; a B's is kept in a per-slot flop with the
  queued completion (``Cfg.axi_exclusive`` only; cleared at allocation and time-out). AxLOCK is
  the issue register's ``excl`` bit.
* Per slot state: ``busy``, ``owed`` (AXI response expected), ``pend`` (completion queued),
  ``expired`` (held: timed out with the table full; late responses discarded by the slot),
  ``logged``, a 24-bit timer, ID, address, write and burst flags, the R beats delivered, the
  beats left in the queued completion and its error and cause. A slot frees when neither
  ``owed`` nor ``pend``.
* Timed-out ID table: per entry valid, ID and direction. The expiring slot (one per cycle, a
  priority encoder over the expiring slots) writes the lowest free entry; R and B are compared
  with every entry (8 comparators each) in parallel with the slot lookup; the final late response
  clears its entry. The same-ID check compares each source's ID with the 8 slot IDs and the 8
  table IDs. The full flag is the AND of the valid flops. The retire command is a registered
  pulse from ``idscp_axim_segtab`` that clears every entry's valid bit and the ``owed`` bit of
  every held slot; the occupancy, full flag and held count for ``XTAB`` are counted from flops.

Timing: the longest paths are the acceptance path (request ID compare against 16 IDs,
arbitration, ready, about 16 gate levels) and the timer compare (24-bit increment and compare per
slot, then the expiry priority encoder). No AXI input reaches ``req_ready_o``.

AXI subordinate: microarchitecture
==================================

Files: ``idscp_axis_top`` (engines, BOOT_CTRL), ``idscp_axis_rd`` (read engine),
``idscp_axis_wr`` (write engine), ``idscp_axis_pkg`` (target decode, next-beat address).

* Port gate in ``idscp_axis_top``: one flop, reset to 0, loaded with 1 at every edge; AWREADY,
  WREADY and ARREADY are the slices' readies ANDed with it (still from flops), the slices'
  valids the AXI valids ANDed with it.
* Each engine: a depth-2 ``idscp_fifo`` on AR (AW and W), an active-burst register (address,
  size, burst, remaining beats, ID, target), and the next-beat address with a 12-bit adder
  (AXI bursts stay in a 4 KB page). A new burst loads in the cycle the last beat of the previous
  one issues.
* Read: a 4-entry R buffer; a beat reserves an entry at issue (``room``), the response fills the
  next entry in order (the TCM tag carries the entry index and is checked by an assertion), R is
  driven from the head entry (mux of flops). Four entries sustain one beat per cycle with the
  TCM's latency of 2.
* Write: a 4-entry in-flight queue of ``{last, id, address}`` popped by the responses, an
  accumulator of the worst response, and a 2-entry B queue whose places are reserved when a
  burst's last beat issues.
* Error events: the read engine keeps the beat address per R-buffer entry, the write engine in
  the in-flight queue; a per-engine flag marks a burst that has logged. Two pending registers and
  the ``err_o`` register in ``idscp_axis_top``.
* Target switches and local beats wait until the unanswered beats answered (TCM and register
  bus responses could otherwise come back out of order).

Timing: TCM and register-bus request outputs are driven from the burst registers and W slice
through a few gates (valid also depends on the target's ready only through the fire signals).

Verification status
===================

This revision (Verilator 5.052 with assertions; each unit test in both configurations):

* ``dv/unit/axim`` passes with seeds 1, 2 and 3 in both configurations (the bench built and run
  with the options of ``make test``, outside ``make``). Besides the phases of the test plan it
  sends, in server-main, write-back bursts (about 250 to 290 per run, about half of them to
  closed segments) and exclusive pairs (about 150 to 190 exclusive writes, 200 to 260 EXOKAY
  answers), and holds W past the time-out of a write-back burst. On the RTL that acknowledged
  a denied or timed-out write-back burst as soon as its completion was queued, the test fails
  (acknowledge after one, or three, of the four beats).
* ``dv/unit/axis`` passes with seed 1 in both configurations (same build).
* ``idscp_axim_top``: Verilator ``-Wall`` and slang lint and the Yosys elaboration checks of
  ``make elab`` are clean in both configurations; the changed files pass
  ``verible-verilog-format --verify``.
* The top-level tests of the AXI ports and of the exclusive accesses (``top_axi_xtab``,
  ``top_buserr``, ``top_boot``, ``top_errors``, ``top_crc_ext``, ``top_restart_unc``,
  ``top_excl_*``, ``top_reset_ports``, ``top_rb_unlisted``, ``top_trace_axi``, ``top_wb_*``,
  ``top_stream``), ``formal_axim_xtab``, the ``axim_starve`` and ``axim_xtab`` proofs, and the
  full ``make lint`` and ``make elab`` were not run at this revision.

Not run: a formal proof of the slot table; a subordinate that answers a timed-out ID with the ID
of another outstanding transaction (the model answers only issued IDs); a response to a
transaction from before a core reset that arrives after the release (the SoC's side of the port
is reset with the complex, manager port above); the subordinate's event drop path is checked
only as an ordered subsequence, the number of dropped events is not checked. Timing of the
manager's paths in server-main was not measured (no synthesis run).
