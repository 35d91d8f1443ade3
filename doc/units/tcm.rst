==============
TCM subsystem
==============

The folder ``rtl/tcm`` holds the tightly coupled memories of the complex: the instruction TCM
(ITCM), the two-bank data TCM (DTCM), one arbiter per RAM, the compute-core firewall, the AMO unit
with the LR/SC reservations, the init engine, the SECDED error reporting, error injection, the
background scrubber with the scrub write-back and the TCM configuration register block. The top module is ``idscp_tcm_top``; every module takes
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
``cc<x>_raw_valid_o``    out   logic                   raw copy of a read, grant cycle + 1 (ccd, cci)
``cc<x>_raw_rdata_o``    out   ``dword_t``             the row or word as read, not corrected
``cc<x>_raw_syn_o``      out   logic                   non-zero syndrome in an enabled lane
``rb_req_valid_i``       in    logic                   register bus, TCM configuration block
``rb_req_ready_o``       out   logic                   always 1
``rb_req_i``             in    ``rb_req_t``            only ``addr[11:0]`` is decoded
``rb_rsp_valid_o``       out   logic                   cycle after acceptance
``rb_rsp_o``             out   ``rb_rsp_t``
``resv_clear_i``         in    logic [N-1:0]           bit h-1 clears the reservation of hart h
``fw_window_o``          out   ``fw_window_t``         private DTCM window (byte offsets in the DTCM)
``init_done_o``          out   logic                   1 from the end of the init engine until reset
``err_itcm_o``           out   ``err_event_t``         ITCM SECDED events of demand requests
``err_dtcm0_o``          out   ``err_event_t``         DTCM bank 0 SECDED events of demand requests
``err_dtcm1_o``          out   ``err_event_t``         DTCM bank 1 SECDED events of demand requests
``err_scrub_o``          out   ``err_event_t``         SECDED events of the scrubber's reads
``err_fw_o``             out   ``err_event_t``         firewall events
``inj_i``                in    ``inj_ctrl_t [2:0]``    error injection: 0 ITCM, 1 DTCM bank 0,
                                                       2 DTCM bank 1
``inj_done_o``           out   logic [2:0]             pulse in the cycle of the injected write
``hpm_fetch_loss_o``     out   logic [N:0]             performance-monitor taps (``Cfg.zihpm``):
``hpm_data_loss_o``                                    bit k set in the cycle after a request of
                                                       hart k (0: control core) waited ungranted
                                                       at an instruction (cci, cmpi) or data
                                                       (ccd, cmpd) port; from flops, 0 without
                                                       ``zihpm``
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
  ports' requests (arbitration); ``ccd_req_ready_o`` depends only on ccd's own ``valid`` and
  request and on flops (see the arbitration below). It is 0 for every port until
  ``init_done_o`` is 1.
* A requester keeps ``valid`` and the payload stable until granted (asserted).
* Every granted request, including an error, gets exactly one response: ``<p>_rsp_valid_o`` is 1 in
  cycle g+2 (g = grant cycle), for one cycle, from flops. ``rsp.tag`` echoes ``req.tag``. A port
  may be granted in every cycle; responses come back in grant order. There is no response
  back-pressure.
* Raw copy (control-core ports ccd and cci only): in cycle g+1, for every granted request that
  reaches a RAM (not the error answers of the next section), ``cc<x>_raw_valid_o`` is 1 with
  ``cc<x>_raw_rdata_o``, the data bits of the codewords as read (lane-aligned like ``rdata``,
  a DTCM word in both halves, 0 for a firewall-blocked request), and ``cc<x>_raw_syn_o``, 1
  when the SECDED syndrome of a lane the request enables is non-zero. The signals come from
  the RAM output and the syndrome tree of cycle g+1, unregistered (the RAM's output timing
  plus the decoder's syndrome XOR tree and the port's 3:1 target multiplexer). The response of
  g+2 is unchanged; the error events are written as before. The compute, external and
  scrubber paths have no raw copy. Writes give a raw copy too (the RAM output of the grant
  cycle: a read-modify-write lane's old word, else unspecified).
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

Each RAM has its own arbiter. Requesters, in fixed priority order: ccd, cci, ext, cmpd, cmpi and
the scrubber last. The scrubber has no wait counter: it is granted only in cycles in which no port
requests the RAM and the RAM is not busy, and its accesses (plain reads and full-lane writes)
never make the RAM busy, so the port grants, wait counters and bounds below are the same with the
scrubber running. Let L be the anti-starvation limit (``TCMCFG_STARVE``, 8..255).
For each RAM and each of ext, cmpd and cmpi there is a wait counter: it counts the cycles in
which that port requests this RAM (``valid`` high, address in this RAM, init done) and is not
granted, saturating at 255, and it is 0 after any cycle in which the port is granted or does not
request this RAM. A port whose counter is at least L at the start of a cycle is starved (the
arbiter keeps a registered starved flag per port; L > 0, so a starved port waited in the
previous cycle and, keeping its request until granted, still requests the RAM).

In a cycle in which the RAM is not busy:

1. if a port is starved, the first starved one in the order ext, cmpd, cmpi is the only port the
   RAM can grant, and it is granted;
2. otherwise the first requesting port in the fixed priority order is granted.

The grant of ccd is therefore its own request of this RAM, the RAM not busy, init done and no
starved port: it depends on flops and ccd's request only, never on the requests of the other
ports. (The arbiter grants nothing in a cycle in which the first starved requester does not
request; TCM ports keep their requests, so this does not occur.)

A request that waits W cycles (cycles with ``valid`` high and ``ready`` low, after init) is
granted at the latest with W = L + 2 on ext, W = L + 3 on cmpd, W = L + 6 on cmpi. With no
competition, W = 0. Derivation: a port becomes starved after L waiting cycles; after a grant it
needs L more waiting cycles before it is starved again, so while one port is starved each port
before it in ext, cmpd, cmpi is granted at most once before it (L >= 8), and the starved port is
granted after those m ports (m = 0, 1, 2) and the busy cycles in between (``idscp_starve_arb``:
W <= L + m + b). The busy cycles b are at most 2 for ext (an AMO granted in its last waiting
cycle before it is starved), 2 for cmpd (a read-modify-write before, one after ext's grant) and
4 for cmpi (a read-modify-write before, one after ext's grant, two after cmpd's AMO). Writes to
``TCMCFG_STARVE`` take effect for the arbitration two cycles after the register write is
accepted.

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
  ``SEV_CORRECTED`` is written. A read-modify-write or an AMO writes back the corrected merged
  word. A read (read, LR, fetch) does not rewrite the word itself; while the scrubber is enabled
  the corrected word is queued for a scrub write-back (see Scrubber).
* Double-bit error: ``rsp.poison = 1`` when the failing word is one the request enables (any byte
  enabled in that lane; always for AMO and LR), and an event of severity ``SEV_UNCORRECTED`` is
  written. A read-modify-write or an AMO that finds a double-bit error in its word does not write
  it; its response has ``error = 1`` and ``poison = 1`` (an AMO still returns the old data).
* Events are written for every word read from a RAM (reads read both ITCM lanes; writes read only
  their read-modify-write lanes), whether or not the request enables it.

Event format, one-cycle pulses of ``valid``. Each RAM has its own output (``err_itcm_o``,
``err_dtcm0_o``, ``err_dtcm1_o``) and the scrubber's reads have ``err_scrub_o``; each output
carries at most one event per cycle, so no event is merged, delayed or dropped:

* ``src``: ``ERR_SRC_ITCM`` / ``ERR_SRC_DTCM``; ``hart = req.hart`` of the request that read the
  word (0 for the scrubber); ``sev``: ``SEV_CORRECTED`` for single-bit errors only,
  ``SEV_UNCORRECTED`` when a word read has a double-bit error (an ITCM row with a single-bit
  error in one lane and a double-bit error in the other is ``SEV_UNCORRECTED``).
* Timing: the event is valid in cycle g+2, where g is the grant cycle, which is also the cycle
  in which the RAM is read (the RAM output and the decoders are in g+1, the event flop is loaded
  at the end of g+1). The same holds for the scrubber's reads.
* ITCM: one event per row read, both lanes folded: ``addr`` = ``ItcmBase`` + row offset, plus 4
  when lane 0 has no error (the address names the first failing lane); ``syndrome[6:0]`` = lane 0
  syndrome, ``syndrome[14:8]`` = lane 1 syndrome (0 for a lane without error), other bits 0.
* DTCM: ``addr`` = ``DtcmBase`` + word offset (bank 1 included), ``syndrome[6:0]`` = syndrome,
  other bits 0.
* The syndrome is the recomputed check bits XOR the stored check bits (bit r for check bit r);
  a single-bit error in data bit j has the syndrome of column j of the parity-check matrix
  (``idscp_secded_pkg::HCol``), one in check bit r has only bit r set.

Poison reaches every requester: ``rsp.poison`` is set on every port (ccd, cci, ext, cmpd, cmpi)
under the rule above. The control core's fetch and load-store unit treat ``error`` or ``poison``
as an access fault; the AXI subordinate answers SLVERR for either (its requests enable the bytes
of the addressed word, so a double-bit error in that word always poisons the response).

Error injection
---------------

``inj_i[k]`` (``idscp_pkg::inj_ctrl_t``, from the error-injection register block; index 0 ITCM,
1 DTCM bank 0, 2 DTCM bank 1) arms an injection. While ``armed`` is 1, the next write of that RAM
flips codeword bit ``bit_a`` and, when ``two`` is 1, bit ``bit_b`` of the written 39-bit lane
codeword, and ``inj_done_o[k]`` is 1 in the cycle of that write (the register clears ``armed`` on
it). Every write counts: full-lane writes and SCs (write in the grant cycle g), read-modify-writes
(write in g+1), AMOs (write in g+2) and scrubber write-backs, from any port; the init engine's
writes do not. Requests that write nothing (firewall-blocked, error answers, failed SCs, a
read-modify-write or AMO on an uncorrectable word) do not count.

* Codeword numbering: bits 0..31 are the data bits, bits 32..38 the check bits 0..6, as
  ``idscp_secded_39_32_enc`` produces them. The 7-bit index of ``inj_ctrl_t`` covers all 39 bits;
  a bit index of 39 or more flips nothing (the write still counts and pulses done).
* ITCM: the written lane takes the flip; a write of both lanes (64-bit write) flips lane 0. Every
  bit of lane 1 is reached by a write of lane 1 alone (a 32-bit or narrower write to the upper
  word of the row), so every stored bit of the ITCM is reachable.
* DTCM: each bank has its own control (``inj_i[1]``, ``inj_i[2]``) and one lane; every bit of a
  bank's 39-bit codeword is reachable.

Scrubber
--------

The scrubber is enabled by ``TCMCFG_SCRUB[0]``. It has two parts, both at the lowest arbitration
priority:

* Walk: it reads every ITCM row (both lanes), then every word of DTCM bank 0, then of bank 1, and
  starts again with the ITCM. The read of the next word is requested ``interval``
  (``TCMCFG_SCRUB[31:16]``, values below 2 act as 2) cycles after the grant of the previous
  read, later while the write-back of the RAM to be read is still waiting, and the request stays
  until granted (a port that keeps a RAM busy delays the walk without limit). Clearing the enable
  stops the walk after the read in progress; the position is kept (reset: ITCM row 0).
  ``TCMCFG_SCRUB_POS`` is the address of the next word the walk reads (ITCM: row address).
  Findings are reported on ``err_scrub_o`` in the format above (``hart`` = 0).
* Write-back: each RAM has one write-back entry (lanes, index, corrected data). It is filled in
  cycle g+1 from a read granted in g that found correctable lanes which the request does not
  rewrite: the walk's reads always, demand reads (read, LR, fetch of any port) while the
  scrubber is enabled. A demand result is not queued while the entry is full or in the cycle in
  which the walk's read of that RAM is granted (the walk finds the word later). The entry
  requests a full-lane write of the corrected data of its lanes; the write-back of a RAM is
  requested before the walk's next read of that RAM. Uncorrectable lanes are reported and never
  written.
* Collision: a write of any port to a lane of the entry's word, granted in any cycle from the
  read's g+1 to the write-back grant (a write with a byte enabled in the lane, an AMO or a
  successful SC), removes that lane from the entry; the write's value stands. The entry is
  dropped when no lane is left. A write-back never clears a reservation.
* ``TCMCFG_SCRUB_COUNT`` counts the lanes written back (walk and demand), saturating at
  0xFFFF_FFFF; it is reset only by the reset.

A demand single-bit error is therefore logged once (on the RAM's output) and rewritten by the
write-back without a second event; the walk logs every erroneous word it reads.

Init engine
-----------

After reset each RAM is written, one word (ITCM: one row, both lanes) per cycle, all RAMs in
parallel, with data 0 and valid check bits. With D = ``max(Cfg.itcm_bytes / 8,
Cfg.dtcm_bytes / 8)`` (rows of the ITCM, words of one DTCM bank), ``init_done_o`` is 1 from the
(D+1)-th rising clock edge after reset is released (server-main: 16385, bringup-min: 513) and stays
1 until reset. Until then every port's ``ready`` is 0 and no wait counter counts. After init
every word reads as 0 without error.

With ``Cfg.mbist``, a RAM under memory self-test holds its init engine at row 0 while the test
runs and starts it again when the test ends, so ``init_done_o`` is 0 from the start of the test
to the end of that init pass (memory self-test chapter, Fencing).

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
``TCMCFG_SCRUB``       0x010   0                        [0] enable, [31:16] interval
``TCMCFG_SCRUB_COUNT`` 0x014   0                        [31:0] lanes written back (RO)
``TCMCFG_SCRUB_POS``   0x018   0                        [31:0] next word address of the walk (RO)
``TCMCFG_REMAP[k]``    0x020   0                        ``Cfg.mbist`` only: [0] enable,
                       + 4k                             [16 +: RW] row; k = 0 ITCM, 1 DTCM
                                                        bank 0, 2 DTCM bank 1
====================== ======= ======================== ========================================

D = log2(``Cfg.dtcm_bytes``). Bits outside the fields read 0 and ignore writes.

* The default window is the top eighth of the DTCM, inside bank 1 (server-main: base 0x1C000,
  size 0x4000; bringup-min: base 0xE00, size 0x200). An empty window (size 0) blocks nothing.
* ``TCMCFG_LOCK`` bit 0 is set by writing 1, is never cleared by a write, and clears only at reset.
  While it is set, writes to ``PRIV_BASE`` and ``PRIV_SIZE`` are ignored and answered with
  ``error = 1``.
* ``TCMCFG_STARVE``: a written value below 8 is stored as 8.
* The window limit ``PRIV_BASE + PRIV_SIZE`` is computed at the write and saturates, so a window
  that reaches past the DTCM covers every offset from ``PRIV_BASE`` to its end.
* ``TCMCFG_SCRUB_COUNT`` and ``TCMCFG_SCRUB_POS`` are read only: a write is ignored and answered
  with ``error = 1``. A read returns the value of the cycle in which it is accepted.
* ``TCMCFG_REMAP[k]`` (with ``Cfg.mbist``; without it the offsets answer with ``error = 1``):
  row remap of TCM RAM k onto its spare row of flops. RW is log2 of the RAM's rows (ITCM rows,
  words of a DTCM bank: 13 and 14 in server-main); other bits read 0. A write loads the spare
  row with the zero codeword. Behaviour: memory self-test chapter (``doc/units/mbist.rst``,
  TCM row remap).

Not built
---------

* The injection registers themselves are in the error-injection register block; this unit has
  only their ``inj_ctrl_t`` inputs. The scrubber's position is not exported as a port (the
  status block's ``STATUS_TCM`` scrubber field is not driven from here).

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
``idscp_tcm_ctrl``         per-RAM controller: arbiter (``idscp_starve_arb`` of
                           ``rtl/common``), RAM lanes, SECDED, RMW/AMO, init
``idscp_tcm_amo_alu``      AMO function of old word and operand
``idscp_tcm_resv``         LR/SC reservations
``idscp_tcm_scrub``        scrubber walk, write-back entries, collision bookkeeping, count
``idscp_tcm_regs``         TCMCFG register block
========================== ==================================================================

Pipeline
--------

* Cycle g (grant): each port decodes its request in parallel with arbitration (target RAM,
  error cases, lane byte enables, firewall window compare, SC reservation check). The arbiter's
  grant is the port's ready. In parallel with the arbitration each requester that writes the
  RAM (ccd, ext and the scrubber's write-back on every RAM, cmpd on the DTCM banks; the fetch
  ports never write) has its lane words encoded, with the injection flip applied, and each
  requester's index is compared with the remapped row. The one-hot grant then drives one
  AND-OR select of the requesters' codewords, indices, lane enables and remap hits onto the RAM
  pins, with the internal access of the cycle (init engine, read-modify-write or AMO
  write-back, selected by flops) as one more term. The stage-1 flops and the reservations take
  the granted request through a second AND-OR mux, selected by the decoded grant index, so its
  loads are not on the grant nets of the RAM pins.
* Cycle g+1: RAM output, one SECDED decoder per lane, correction. The control-core ports pass
  the RAM output (data bits) and the non-zero-syndrome flag on as their raw copy. The port
  that was granted in g loads its response flop from the corrected data; the error event flops load; the scrubber's
  write-back entry of the RAM loads correctable lanes. For a
  read-modify-write the corrected word is merged with the write data, re-encoded and written in
  this cycle (decoder, byte mux and encoder after the macro output). For an AMO the corrected
  old word is registered, with the operand, function, index and write-back flag. These AMO
  registers are reset although they are read only in the AMO's g+2: the synthesized write-data
  mux of a DTCM bank can share terms of the AMO adder with its select, so in a gate-level
  simulation that starts with unknown flops, unknown AMO registers make the write data of every
  later write unknown (the logic is x OR NOT x on them; the netlist's values are correct).
* Cycle g+2: response valid. For an AMO the ALU works on the registered old word and the encoded
  result is written to the RAM (the 32-bit add is not placed behind the decoder, so the AMO holds
  the bank one cycle longer than a read-modify-write).
* Encoders: one per writing requester and lane, plus one per lane for the internal write (the
  init engine's zero word, the merged read-modify-write word or the AMO result, selected by
  flops): the ITCM has eight (three writers and the internal write, two lanes), each DTCM bank
  five (four writers and the internal write), 18 in all.

Arbiter
-------

Each RAM controller uses the common ``idscp_starve_arb`` with six requesters (index = priority:
ccd, cci, ext, cmpd, cmpi, scrubber), counters on ext, cmpd and cmpi only (``CntMask``; the
scrubber and cci have none, so cci never preempts the compute core), ``block_i`` in busy and
init cycles (waiting still counts) and ``advance_i`` = 1 (ready is the grant, so every grant is
taken). The starved flags are registered: the limit compare is off the grant path, which feeds
the RAM address and enable. When a flag is set, the candidate is the first flagged requester
alone; otherwise the priority select over the requests applies. The grant of ccd is
``req && !block && !starved_any``, with no path from the other requesters' decode; it goes
through ``idscp_tcm_port`` (OR with the error answer, itself from ccd's decode) to
``ccd_req_ready_o``.

Timing
------

* Grant path: port address decode (region compare of ``addr[31:20]``, range OR, bank bit) and
  ``init_done`` gating, then the six-input priority select with registered starved flags. The
  ccd grant is one AND of its own decode with flops (busy, init done, no starved flag), so the
  other ports' request paths (the AXI subordinate's request through ext) do not reach
  ``ccd_req_ready_o``. The
  firewall compare (two comparators against registered base and limit) and the SC reservation
  compare run in parallel and only gate the RAM write enable and the response flags.
* Grant to the macro pins: the grant's buffer tree, one AND-OR select of precomputed terms
  (codewords, indices, lane enables) and, with ``Cfg.mbist``, the self-test collar's
  multiplexer; the macro wrapper adds the row decode of its enables. The encoders, the
  injection XOR and the remap row compares are on the request's own path, in parallel with the
  port decode and the arbitration, not behind the grant.
* Cycle g+1 after the macro: SECDED decode and correction (about four XOR levels plus the
  syndrome match), then a 4:1 port response mux into the response flops. For a read-modify-write
  also the byte merge and the encoder of the write data in front of the macro input; this is the
  longest RAM-output path of the subsystem and is the one to check in synthesis.
* Cycle g+2 (AMO): 32-bit add or compare from flops, result mux, encoder, macro input.
* Scrubber: its request valid and payload come from flops. The collision check compares the
  index of every requester's decoded request with the write-back entry's index in parallel with
  the arbitration; the one-hot grant only selects the result, which ends in the entry's flops, so
  neither the write-back nor the check is on the grant path. The entry fill uses the decoder
  outputs of g+1 like the response flops.
* Injection: one XOR per writer and lane after its encoder, ahead of the grant select (the mask
  comes from register inputs, the lane select from the writer's own write flags; lane 0's word
  is written only when lane 0 is written, so its select is the armed flag alone).

Verification status
-------------------

``make test TESTS=tcm`` (``dv/unit/tcm``, both configurations, Verilator 5.052 with assertions
on, seed 1) passes. Its reference model checks every cycle; besides the items below it runs:

* injection through ``inj_i``: 54 injections, one and two bits, into every RAM, by a write of
  each writing port on each lane it writes (ITCM: ccd and ext 64-bit, one-lane and
  read-modify-write writes; DTCM: ccd and ext full writes, ext byte writes, cmpd writes, AMOs
  and SCs), one index past the codeword; the done cycle, the raw codeword in the RAM (the
  bench's own encoder and column table) and the read-back event; an injection armed during the
  init engine; one-bit injections into six scrubber write-backs (ITCM lanes 0 and 1, both DTCM
  banks);
* scrubber: a full walk of every word at interval 2 with single and double errors in all three
  RAMs (order, exact timing, events, write-back lanes and data, count, uncorrectable words left
  unchanged), 3000 cycles at interval 9 with exact spacing, four collisions (a control-core store
  in the read's g+1 and while the write-back waits behind external reads; on the ITCM a one-lane
  store leaving the other lane's write-back), twelve demand write-backs (fetch, external and
  compute reads), the read-only registers and a write to them;
* per-RAM event outputs: the random SECDED phase with both banks reporting in one cycle.

Not run: the scrubber under random port traffic (the scrub phases are directed; the random phases
run with the scrubber disabled), demand results dropped while an entry is full, gate-level and
synthesis timing.

Run before by the designer (scratch testbench, not the tests of record), on server-main and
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
  these are all part of ``dv/unit/tcm`` now;
* random: 20,000 cycles of traffic on all ports with a reference model (reads, full and partial
  writes, AMOs, LR/SC, errors, firewall hits, reservation clears), checking every response and
  firewall event and the wait bounds (observed maximum waits with L = 8: ext 9, cmpd 9, cmpi 10).

The test of record also runs reset under traffic and random SECDED errors under random traffic.
