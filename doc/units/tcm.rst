==============
TCM subsystem
==============

The folder ``rtl/tcm`` holds the tightly coupled memories of the complex: the instruction TCM
(ITCM), the two-bank data TCM (DTCM), one arbiter per RAM, the compute-core firewall, the AMO unit
with the LR/SC reservations, the init engine, the SECDED error reporting and the TCM
configuration register block. The top module is ``idscp_tcm_top``; every module takes
``parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain``. Request and response types
are ``tcm_req_t`` and ``tcm_rsp_t`` of ``idscp_pkg``.

Interface
=========

======================== ===== ======================= ==============================================
signal                   dir   type                    meaning
======================== ===== ======================= ==============================================
``clk_i``                in    logic                   ``clk_core``
``rst_ni``               in    logic                   asynchronous active-low reset
``<p>_req_valid_i``      in    logic                   request of TCM port ``<p>``
``<p>_req_ready_o``      out   logic                   grant (see below)
``<p>_req_i``            in    ``tcm_req_t``           request payload
``<p>_rsp_valid_o``      out   logic                   response valid, grant cycle + 2
``<p>_rsp_o``            out   ``tcm_rsp_t``           response payload
``rb_req_valid_i``       in    logic                   register bus, TCM configuration block
``rb_req_ready_o``       out   logic                   always 1
``rb_req_i``             in    ``rb_req_t``            only ``addr[11:0]`` is decoded
``rb_rsp_valid_o``       out   logic                   cycle after acceptance
``rb_rsp_o``             out   ``rb_rsp_t``
``resv_clear_i``         in    logic [N-1:0]           bit h-1 clears the reservation of hart h
``fw_window_o``          out   ``fw_window_t``         private DTCM window (byte offsets in the DTCM)
``init_done_o``          out   logic                   1 from the end of the init engine until reset
``err_itcm_o``           out   ``err_event_t``         ITCM SECDED events
``err_dtcm_o``           out   ``err_event_t``         DTCM SECDED events
``err_fw_o``             out   ``err_event_t``         firewall events
======================== ===== ======================= ==============================================

N is ``Cfg.num_cmp_harts``. The five TCM ports ``<p>`` are:

======== ================================== ================================================
``<p>``  requester                          allowed accesses
======== ================================== ================================================
``ccd``  control-core data                  ITCM and DTCM: read, write
``cci``  control-core instruction fetch     ITCM: read
``ext``  AXI subordinate and debug bus      ITCM and DTCM: read, write
``cmpd`` compute-core data                  ITCM: read; DTCM: read, write, AMO, LR, SC
``cmpi`` compute-core instruction fetch     ITCM: read
======== ================================== ================================================

Access rights follow the port a request arrives on, never its ``master`` field (an assertion
checks that ``master`` matches the port: ``TCM_MST_CC`` on ccd/cci, ``TCM_MST_EXT`` on ext,
``TCM_MST_CMP`` on cmpd/cmpi). ``hart`` is used for reservations and error events only.

Port handshake and latency
--------------------------

* A request is granted in a cycle in which ``<p>_req_valid_i`` and ``<p>_req_ready_o`` are both
  high. ``<p>_req_ready_o`` is combinational from the port's ``valid`` and address and the other
  ports' requests (arbitration); it is 0 for every port until ``init_done_o`` is 1.
* A requester keeps ``valid`` and the payload stable until granted (asserted).
* Every granted request, including an error, gets exactly one response: ``<p>_rsp_valid_o`` is 1 in
  cycle g+2 (g = grant cycle), for one cycle, from flops. ``rsp.tag`` echoes ``req.tag``. A port
  may be granted in every cycle; responses come back in grant order. There is no response
  back-pressure.
* Data is lane-aligned: byte i of ``wdata``, ``rdata`` and ``be`` is the byte at address
  ``{addr[31:3], i}``. An ITCM access covers the 64-bit row at ``addr[31:3]``: lane 0 is bits
  [31:0] (``be[3:0]``), lane 1 bits [63:32] (``be[7:4]``). A DTCM access covers the 32-bit word at
  ``addr[31:2]``; its data and byte enables are the half selected by ``addr[2]``. A DTCM read
  returns the word in both halves of ``rdata``.
* ``rsp.rdata`` is the corrected data for reads and LR, the old word for AMOs, and unspecified for
  writes and SC. It is 0 for the error answers of the next section and for firewall-blocked
  requests; an AMO that finds an uncorrectable word returns the old (poisoned) word with
  ``error = 1``.

Address decode and error responses
----------------------------------

The ITCM is ``addr[31:20] == 0x000``, offset ``addr[19:0]``; the DTCM is ``addr[31:20] == 0x001``.
The DTCM bank is offset bit ``log2(Cfg.dtcm_bytes) - 1`` (bank 0 the lower half, bank 1 the upper
half). The following requests are granted without any RAM access (``ready`` = ``valid`` once init
is done, independent of arbitration) and answered at g+2 with ``error = 1``, ``poison = 0``,
``rdata = 0``, ``sc_fail = 1`` for an SC and 0 otherwise. They change no state (RAM, reservation).

* address outside both TCM windows, or offset at or beyond ``Cfg.itcm_bytes`` /
  ``Cfg.dtcm_bytes``;
* ``op`` not one of the five ``tcm_op_e`` values, or an AMO whose ``amo`` is not an ``amo_op_e``
  value;
* on cci or cmpi: a DTCM address, or any op other than ``TCM_OP_READ``;
* AMO, LR or SC on ccd or ext, or to the ITCM, or with ``addr[1:0] != 0``;
* on cmpd: a write, AMO or SC to the ITCM (also a firewall event, see below).

Operations
----------

* Read: returns the row (ITCM) or word (DTCM).
* Write: each 32-bit lane (the DTCM word) is handled by its byte enables: all four set - written
  directly; none set - untouched (no RAM access for that lane); some set - read-modify-write (the
  lane is read, corrected, merged and written back with new check bits). A DTCM write with no
  byte enabled accesses no RAM and changes nothing.
* AMO (cmpd, DTCM): ``AMO_SWAP``, ``ADD``, ``XOR``, ``AND``, ``OR``, ``MIN``, ``MAX`` (signed),
  ``MINU``, ``MAXU`` (unsigned) on the word at ``addr[31:2]``; the operand is the word's half of
  ``wdata``; ``be`` is ignored. The bank writes ``f(old, operand)`` and the response returns
  ``old``. No other access to the bank can come between the read and the write.
* LR (cmpd, DTCM): a read of the word (``be`` ignored) that also sets the reservation of hart
  ``req.hart`` to the word address.
* SC (cmpd, DTCM): writes the word (``be`` ignored) and returns ``sc_fail = 0`` iff hart
  ``req.hart`` holds a valid reservation for this word address at the grant cycle and the word is
  not in the private window; otherwise nothing is written and ``sc_fail = 1``. ``sc_fail`` is 0 for
  every op other than SC.

RAM busy cycles
---------------

A RAM that grants a request in cycle g grants nothing in:

* cycle g+1, if the request is a write with a partially enabled lane (read-modify-write);
* cycles g+1 and g+2, if the request is an AMO.

All other requests (reads, LR, full writes, SC, firewall-blocked requests) leave the RAM free in
g+1. The ITCM and the two DTCM banks are independent: in one cycle each of the three can grant one
request, so two ports accessing different RAMs proceed in the same cycle. Requests to one RAM are
performed in grant order; a read granted after a write to the same word returns the written data.

Arbitration and anti-starvation
-------------------------------

Each RAM has its own arbiter. Requesters, in fixed priority order: ccd, cci, ext, cmpd, cmpi (and
the scrubber last, not built). Let L be the anti-starvation limit (``TCMCFG_STARVE``, 8..255).
For each RAM and each of ext, cmpd and cmpi there is a wait counter: it counts the cycles in
which that port requests this RAM (``valid`` high, address in this RAM, init done) and is not
granted, saturating at 255, and it is 0 after any cycle in which the port is granted or does not
request this RAM. A port whose counter is at least L at the start of a cycle is starved.

In a cycle in which the RAM is not busy:

1. if a starved port requests the RAM, the first starved one in the order ext, cmpd, cmpi is
   granted;
2. otherwise the first requesting port in the fixed priority order is granted.

So a request that waits W cycles (cycles with ``valid`` high and ``ready`` low, after init) is
granted at the latest with W = L + 2 on ext, W = L + 3 on cmpd, W = L + 6 on cmpi. With no
competition, W = 0. Writes to ``TCMCFG_STARVE`` take effect for the arbitration two cycles
after the register write is accepted.

Firewall
--------

The firewall applies to the compute ports only:

* cmpd write, AMO or SC to the ITCM: error response as above, no access.
* cmpd write, AMO or SC to a DTCM word whose offset lies in the private window
  ``[PRIV_BASE, PRIV_BASE + PRIV_SIZE)``: arbitrated normally as a single-cycle access, nothing is
  written, the reservation state is unchanged, the response has ``error = 1`` (and
  ``sc_fail = 1`` for an SC). cmpd reads and LRs of the window are allowed.
* Each of these writes an event on ``err_fw_o`` in cycle g+1: ``src = ERR_SRC_FIREWALL``,
  ``sev = SEV_UNCORRECTED``, ``hart = req.hart``, ``addr = req.addr``, ``syndrome = 0``.
* A compute fetch of the DTCM is an error response without a firewall event.

The window is exported on ``fw_window_o`` (``base = PRIV_BASE``, ``size = PRIV_SIZE``) for the
load-store unit's precise fault. A change of the window takes effect for grants in the cycle after
the register write is accepted.

Reservations
------------

* One reservation per compute hart h = 1..N: valid bit and word address (4-byte granule).
* Set by an LR of hart h at its grant (replacing an older one).
* Cleared, for every hart whose reservation address matches, at the grant of a request that writes
  the word: a write with at least one byte enabled in the word, an AMO, a successful SC, from any
  port (firewall-blocked requests and error responses do not write). The clear happens at the grant
  even if an uncorrectable error later cancels the write-back.
* An SC of hart h clears the reservation of hart h (success or failure).
* ``resv_clear_i[h-1]`` clears hart h's reservation at the clock edge; it wins over an LR of the
  same hart granted in that cycle.
* An SC granted in cycle g sees the effect of every grant up to g-1.

SECDED and poison
-----------------

Every 32-bit word (ITCM lane, DTCM word) is stored with 7 check bits ((39,32) Hsiao code).

* Single-bit error: the data is corrected in the response and an event of severity
  ``SEV_CORRECTED`` is written. The word in the RAM is not rewritten by a read (the demand scrub
  write-back queue and the background scrubber are not built yet); a read-modify-write or an AMO
  writes back the corrected merged word.
* Double-bit error: ``rsp.poison = 1`` when the failing word is one the request enables (any byte
  enabled in that lane; always for AMO and LR), and an event of severity ``SEV_UNCORRECTED`` is
  written. A read-modify-write or an AMO that finds a double-bit error in its word does not write
  it; its response has ``error = 1`` and ``poison = 1`` (an AMO still returns the old data).
* Events are written for every word read from a RAM (reads read both ITCM lanes; writes read only
  their read-modify-write lanes), whether or not the request enables it.

Event format (``err_itcm_o`` and ``err_dtcm_o``), one-cycle pulses of ``valid``:

* ``src``: ``ERR_SRC_ITCM`` / ``ERR_SRC_DTCM``; ``hart = req.hart`` of the request that read the
  word; ``sev`` as above (a row with a single-bit error in one lane and a double-bit error in the
  other is ``SEV_UNCORRECTED``).
* ITCM: one event per row read, in cycle g+2. ``addr`` = ``ItcmBase`` + row offset, plus 4 when
  lane 0 has no error; ``syndrome[6:0]`` = lane 0 syndrome, ``syndrome[14:8]`` = lane 1 syndrome
  (0 for a lane without error), other bits 0.
* DTCM: ``addr`` = ``DtcmBase`` + word offset, ``syndrome[6:0]`` = syndrome. The event is in
  cycle g+2. In each cycle the candidates are the event waiting from earlier cycles (at most one)
  and the new events of bank 0 and bank 1; they are ranked uncorrected before corrected, then the
  waiting one, then bank 0, then bank 1. The first is output in this cycle, the second waits for
  the next cycle, a third is dropped. An uncorrectable event is therefore valid in g+2 (two cycles
  after the RAM read cycle g) unless another uncorrectable event is output in that cycle; both
  banks reporting in one cycle output two events in consecutive cycles.

Init engine
-----------

After reset each RAM is written, one word (ITCM: one row, both lanes) per cycle, all RAMs in
parallel, with data 0 and valid check bits. With D = ``max(Cfg.itcm_bytes / 8,
Cfg.dtcm_bytes / 8)`` (rows of the ITCM, words of one DTCM bank), ``init_done_o`` is 1 from the
(D+1)-th rising clock edge after reset is released (server-main: 16385, bringup-min: 513) and stays
1 until reset. Until then every port's ``ready`` is 0 and no wait counter counts. After init
every word reads as 0 without error.

Configuration registers (TCMCFG block)
--------------------------------------

The block sits at ``TcmCfgBase`` in the private register segment. Requests are accepted every
cycle (``rb_req_ready_o = 1``) and answered in the next cycle. Writes honour ``strb`` per byte.
Reads are allowed from every master; a write from a master other than ``RB_MST_CC`` is ignored and
answered with ``error = 1``; so is any access to an offset not listed below.

====================== ======= ======================== ========================================
register               offset  reset                    fields
====================== ======= ======================== ========================================
``TCMCFG_PRIV_BASE``   0x000   ``dtcm_bytes * 7 / 8``   [D-1:2] window base, byte offset in DTCM
``TCMCFG_PRIV_SIZE``   0x004   ``dtcm_bytes / 8``       [D:2] window size in bytes
``TCMCFG_LOCK``        0x008   0                        [0] lock (write 1 to set)
``TCMCFG_STARVE``      0x00C   16                       [7:0] anti-starvation limit L
``TCMCFG_SCRUB``       0x010   0                        [31:0] scrubber settings (storage only)
====================== ======= ======================== ========================================

D = log2(``Cfg.dtcm_bytes``). Bits outside the fields read 0 and ignore writes.

* The default window is the top eighth of the DTCM, inside bank 1 (server-main: base 0x1C000,
  size 0x4000; bringup-min: base 0xE00, size 0x200). An empty window (size 0) blocks nothing.
* ``TCMCFG_LOCK`` bit 0 is set by writing 1, is never cleared by a write, and clears only at reset.
  While it is set, writes to ``PRIV_BASE`` and ``PRIV_SIZE`` are ignored and answered with
  ``error = 1``.
* ``TCMCFG_STARVE``: a written value below 8 is stored as 8.
* ``TCMCFG_SCRUB`` is read/write storage reserved for the background scrubber, which is not built
  yet; it has no effect.

Not built yet
-------------

* Background scrubber and demand scrub write-back of corrected read addresses (the arbiter has
  the lowest-priority scrubber requester tied off).
* Error-injection registers per RAM (the write path of each RAM has one check-bit encoder per
  lane where an injection mask will be applied).

Microarchitecture
=================

Modules
-------

========================== ==================================================================
module                     function
========================== ==================================================================
``idscp_tcm_pkg``          unit types: decoded request, RAM response, requester indices
``idscp_tcm_top``          ports, RAM controllers, reservations, registers, error outputs
``idscp_tcm_port``         per-port decode, firewall, SC check, response pipeline
``idscp_tcm_arb``          per-RAM fixed-priority arbiter with wait counters
``idscp_tcm_ctrl``         per-RAM controller: arbiter, RAM lanes, SECDED, RMW/AMO, init
``idscp_tcm_amo_alu``      AMO function of old word and operand
``idscp_tcm_resv``         LR/SC reservations
``idscp_tcm_err_merge``    merges the two DTCM banks' events into one event per cycle
``idscp_tcm_regs``         TCMCFG register block
========================== ==================================================================

Pipeline
--------

* Cycle g (grant): each port decodes its request in parallel with arbitration (target RAM,
  error cases, lane byte enables, firewall window compare, SC reservation check). The arbiter's
  grant is the port's ready. The granted request is selected by an AND-OR mux and drives the
  RAM address, enable and, for full-lane writes, the encoded write data.
* Cycle g+1: RAM output, one SECDED decoder per lane, correction. The port that was granted in g
  loads its response flop from the corrected data; the error event flops load. For a
  read-modify-write the corrected word is merged with the write data, re-encoded and written in
  this cycle (decoder, byte mux and encoder after the macro output). For an AMO the corrected
  old word is registered.
* Cycle g+2: response valid. For an AMO the ALU works on the registered old word and the encoded
  result is written to the RAM (the 32-bit add is not placed behind the decoder, so the AMO holds
  the bank one cycle longer than a read-modify-write).

Arbiter
-------

``idscp_tcm_arb`` mirrors the common ``idscp_starve_arb`` with three differences needed here: the
starved flags are registered (the limit compare is off the grant path, which feeds the RAM
address and enable), a block input stops every grant in busy and init cycles while waiting still
counts, and only ext, cmpd and cmpi (and later the scrubber) have counters, so cci never
preempts the compute core.

Timing
------

* Grant path: port address decode (region compare of ``addr[31:20]``, range OR, bank bit) and
  ``init_done`` gating, then the six-input priority select with registered starved flags. The
  firewall compare (two comparators against registered base and limit) and the SC reservation
  compare run in parallel and only gate the RAM write enable and the response flags.
* Cycle g+1 after the macro: SECDED decode and correction (about four XOR levels plus the
  syndrome match), then a 4:1 port response mux into the response flops. For a read-modify-write
  also the byte merge and the encoder of the write data in front of the macro input; this is the
  longest RAM-output path of the subsystem and is the one to check in synthesis.
* Cycle g+2 (AMO): 32-bit add or compare from flops, result mux, encoder, macro input.

Verification status
-------------------

Run by the designer (scratch testbench, not the tests of record), on server-main and
bringup-min, Verilator 5 with assertions on and random initial state:

* directed: fixed latency and tags on all five ports, the priority order with all five ports
  requesting the ITCM, three RAMs granting in one cycle, ITCM full and lane RMW writes, DTCM byte
  write with its busy cycle (next grant at g+2), all nine AMO functions and the AMO busy cycles
  (next grant at g+3), anti-starvation with L = 16 and L = 8 (cmpd granted after exactly L waiting
  cycles behind a continuous ccd stream), clamping of ``TCMCFG_STARVE``, the firewall (window,
  ITCM, below the window, control core and ext allowed, fetch of DTCM, AMO misuse, misaligned,
  out of range, outside the TCMs), the register block (ext write denied, lock, unmapped offset,
  scrubber storage), LR/SC success and failure (cleared by a control-core byte write, another
  hart's SC, ``resv_clear_i``, another hart's AMO), SECDED single and double errors on DTCM and
  ITCM (correction, poison, event address, hart and syndrome lanes, lane-selective poison, RMW
  and AMO on an uncorrectable word, write-back of a corrected RMW, both banks in one cycle);
* random: 20,000 cycles of traffic on all ports with a reference model (reads, full and partial
  writes, AMOs, LR/SC, errors, firewall hits, reservation clears), checking every response and
  firewall event and the wait bounds (observed maximum waits with L = 8: ext 9, cmpd 9, cmpi 10).

Not run: reset under traffic, random SECDED injection, gate-level and synthesis timing.
