=========================
Error management unit
=========================

The folder ``rtl/emu`` holds the error management unit (EMU) of the complex and the error
injection register block. The top module is ``idscp_emu_top``; every module takes
``parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain``. The EMU takes the error
events of the complex on 21 event ports, keeps one error record per record bank, counts the
corrected events of each bank, interrupts the control core (firmware first) and drives the two
error levels of the SoC error aggregator. The injection block holds one injection control per
protected array.

Interface
=========

===================== ===== ====================== =========================================
signal                dir   type                   meaning
===================== ===== ====================== =========================================
``clk_i``             in    logic                  ``clk_core``
``rst_ni``            in    logic                  asynchronous active-low reset
``events_i[p]``       in    ``err_event_t`` [21]   event port p (``err_port_e``); any number
                                                   of ports may be valid in a cycle
``rb_req_valid_i``    in    logic                  register bus, EMU block (shared segment)
``rb_req_ready_o``    out   logic                  always 1
``rb_req_i``          in    ``rb_req_t``           ``addr[11:2]`` and ``master`` are decoded
``rb_rsp_valid_o``    out   logic                  one cycle after each accepted request
``rb_rsp_o``          out   ``rb_rsp_t``
``inj_req_valid_i``   in    logic                  register bus, injection block (private)
``inj_req_ready_o``   out   logic                  always 1
``inj_req_i``         in    ``rb_req_t``           ``addr[11:2]`` and ``master`` are decoded
``inj_rsp_valid_o``   out   logic                  one cycle after each accepted request
``inj_rsp_o``         out   ``rb_rsp_t``
``inj_o[k]``          out   ``inj_ctrl_t`` [K]     injection control of array k, from flops
``inj_done_i[k]``     in    logic [K]              pulse: array k took the flip
``irq_o``             out   logic                  level, control-core local interrupt
                                                   ``CcLocalEmu``
``err_uncorrected_o`` out   logic                  level, from a flop
``err_fatal_o``       out   logic                  level, from a flop
``voter_err_o``       out   ``err_event_t``        copy disagreement of the unit's triplicated
                                                   registers (``ERR_SRC_EMU_VOTER``), from a
                                                   flop; fed back into ``events_i[18]``
===================== ===== ====================== =========================================

K = ``num_inj_arrays(Cfg)``: ``NumInjFixed + Cfg.num_cmp_harts``, plus 3 ``Cfg.num_cmp_harts``
with ``Cfg.recovery`` (23 in server-main, 9 in bringup-min; section Registers (error injection
block)). B = ``Cfg.emu_banks`` (8 in server-main, 2 in bringup-min). No output depends
combinationally on an input: ``rb_rsp_*``, ``inj_rsp_*``, ``inj_o``, ``err_uncorrected_o`` and
``err_fatal_o`` are flops; ``irq_o`` is an OR of flops. ``voter_err_o`` carries ``src`` =
``ERR_SRC_EMU_VOTER`` (14), ``sev`` = ``SEV_CORRECTED`` and 0 in ``hart``, ``addr`` and
``syndrome``; only its valid bit changes. The complex (``idscp_periph``) connects it to
``events_i[ERR_PORT_EMU_VOTER]`` (port 18), so the unit logs its own disagreements like any other
event.

Record banks
============

The bank of an event is ``emu_bank_of(Cfg, events_i[p].src)`` (the table
``Cfg.emu_bank_of_src``), never the port. The tables of the two shipped configurations:

========== ========================== =================== ===================
source id  ``err_src_e``              bank (server-main)  bank (bringup-min)
========== ========================== =================== ===================
0          ``ERR_SRC_ITCM``           0                   0
1          ``ERR_SRC_DTCM``           1                   0
2          ``ERR_SRC_IC``             2                   0
3          ``ERR_SRC_DC``             3                   0
4          ``ERR_SRC_CMP_RF``         4                   0
5          ``ERR_SRC_CC_VOTER``       5                   1
6          ``ERR_SRC_CTQ_VOTER``      5                   1
7          ``ERR_SRC_AXI``            6                   1
8          ``ERR_SRC_FIREWALL``       7                   1
9          ``ERR_SRC_WDT``            7                   1
10         ``ERR_SRC_QUIESCE``        7                   1
11         ``ERR_SRC_AXIS``           6                   1
12         ``ERR_SRC_WDT_VOTER``      5                   1
13         ``ERR_SRC_RC_VOTER``       5                   1
14         ``ERR_SRC_EMU_VOTER``      5                   1
15         ``ERR_SRC_INTC_VOTER``     5                   1
16         ``ERR_SRC_RB_VOTER``       5                   1
17         ``ERR_SRC_RCV``            4                   1
18         ``ERR_SRC_RTM``            4                   1
19..31     (not assigned)             7                   1
========== ========================== =================== ===================

Each bank holds:

* a record: valid, severity (``err_sev_e``), source, hart, address, syndrome, overflow;
* an 8-bit record sequence number (see Record sequence number);
* a 16-bit corrected-event counter (saturating at 0xFFFF) and a 16-bit threshold;
* a threshold-reached flag: registered ``(thresh != 0) && (count >= thresh)``;
* control: record interrupt enable, threshold interrupt enable, uncorrected-output enable.

Severity order: fatal (3) > uncorrected (2) > deferred (1) > corrected (0), the numeric order
of ``err_sev_e``.

Intake rule (per bank, per cycle)
---------------------------------

Every event is recorded, sets overflow, or both; every corrected event is also counted. Let E
be the set of valid events of one cycle whose source maps to bank b (after the input register,
see Latency), and let the record be the bank's record after the clear of the same cycle (see
Clear and event in the same cycle).

1. The *winner* of E is the event of highest severity; on a tie the lowest port index.
2. If E is not empty and the record is not valid, the winner is written into the record:
   valid = 1, severity, source, hart, address and syndrome of the winner. Overflow keeps its
   value, except as in rule 5.
3. If E is not empty, the record is valid and the winner's severity is strictly higher than the
   record's, the winner overwrites the record (all fields but overflow) and overflow is set
   (the information of the overwritten record is lost).
4. If E is not empty, the record is valid and the winner's severity is equal to or lower than
   the record's, the record keeps its fields and overflow is set.
5. If E holds two or more events, overflow is set (every event but the winner is not recorded).
6. The counter adds the number of corrected events in E (0..21) in one step, saturating at
   0xFFFF. Corrected events take part in rules 1..5 like any other event.

In short: overflow is set when an event of the bank is not kept in the record, or when the
record is replaced while valid. An event with no valid event port bit is ignored.

Records and fields keep their values until the next event written into the record: clearing
valid leaves severity, source, hart, address and syndrome readable with their old values.

Record sequence number
----------------------

B_STATUS[23:16] is the bank's record sequence number ``seq`` (8 bits, reset 0, read only). It
is incremented by one (modulo 256) at the end of every cycle in which the record changes, by at
most one per cycle however many changes the cycle makes. The record changes in a cycle when at
least one of these holds:

* a clear takes effect on a bit that reads 1 (valid or overflow, see Clear);
* an event is written into the record (rule 2, a new event into an empty record, or rule 3, an
  overwrite by higher severity);
* overflow goes from 0 to 1 (rules 3, 4, 5), counted from its value after the clear of the same
  cycle.

In no other cycle does ``seq`` change: an event that meets a record whose overflow is already 1
and that is not written into it (rule 4 or 5) leaves the record and ``seq`` unchanged (the loss
of information is already shown by overflow). A change of the counter, the threshold or B_CTRL
is not a change of the record.

Without a clear, a record changes at most five times (the first event, three overwrites of
rising severity, overflow set), so between a read and the clear that uses the read's ``seq`` the
number cannot wrap back to the read value: only the control core's own clears, which it issues
in order, add further changes.

Clear
-----

A control-core write of B_STATUS *requests* a clear of valid when it writes strobe 0 with
``wdata[0]`` = 1, and of overflow when it writes strobe 1 with ``wdata[11]`` = 1. The request
*matches* when the write also has strobe 2 and ``wdata[23:16]`` equals ``seq`` of the cycle in
which the write is accepted (the value that a read accepted in that cycle returns).

* A matching request clears the requested bits (valid, overflow or both).
* A request that does not match (``wdata[23:16]`` differs from ``seq``, or strobe 2 is not set)
  is a *stale clear*: it changes neither the record nor ``seq``, and it increments
  EMU_STALE_CLEARS. It is answered like any write (``error = 0``).
* A B_STATUS write that requests no clear changes nothing and is not counted. Writes of
  B_STATUS by other masters are ignored and not counted.

Firmware reads B_STATUS (and, for a consistent record, B_ADDR and B_SYNDROME, then B_STATUS
again to check that ``seq`` did not change in between), handles the record and writes back the
W1C bits together with the ``seq`` it read. If the record changed after the read (a new event,
an overwrite or overflow set), the clear is stale and the new information stays in the record,
valid; the control core reads the bank again. No record is cleared that the control core has
not read.

Clear and event in the same cycle
---------------------------------

A write of B_STATUS by the control core acts first, then the events of the same cycle: the
record that rules 2..5 see is the record with the cleared bits removed. The match is decided on
``seq`` before the events of the cycle, so an event of the write's cycle never makes the clear
stale.

* Matching clear of valid (W1C bit 0) and an event of the bank in the same cycle: the winner is
  written into the record (rule 2); the record reads valid with the new event and ``seq`` + 1.
  The event is not lost.
* Matching clear of overflow (W1C bit 11) and an overflow condition in the same cycle: overflow
  reads 1 and ``seq`` is incremented (the clear and the new overflow are changes).
* Matching clear of both and one event: the record holds the event, overflow reads 0, ``seq``
  + 1.
* Stale clear and events in the same cycle: the clear is ignored and counted; the events meet
  the record unchanged by the clear (rules 2..5), and ``seq`` changes only if they change the
  record.

Stale-clear counter
-------------------

EMU_STALE_CLEARS (offset 0x804) is one 16-bit count for the whole unit of the stale clears of
all banks, saturating at 0xFFFF (at most one stale clear per cycle: one write per cycle). It is
read only for every master: a write is ignored (``error = 0``) and does not clear it. Only the
reset clears it; firmware keeps the last value it read and uses the difference.

A write of B_CE_COUNT in cycle w replaces the count read in cycle w (strobe by strobe); the
corrected events whose increment arrives in the same cycle (events of ``events_i`` in cycle
w-2, see Latency) are added to the written value. No corrected event is lost by a write.

Interrupt and outputs
---------------------

* ``irq_o`` = OR over the banks of (record valid AND B_CTRL[0]) OR (threshold reached AND
  B_CTRL[1]). It is a level: it stays high while a record is valid (every new record of an empty
  bank raises it) and falls when the control core clears the valid bits (or the enables).
* ``err_uncorrected_o`` = registered OR over the banks of (record valid AND severity is
  uncorrected or fatal AND B_CTRL[2]).
* ``err_fatal_o`` = registered OR over the banks of (record valid AND severity is fatal),
  independent of B_CTRL.

Latency
-------

Cycle e is the cycle in which ``events_i`` shows the event.

=============================================== ================== =========================
effect                                          first cycle        clock edges after e
=============================================== ================== =========================
event in the input register                     e + 1              1
record valid (read accepted in this cycle sees  e + 2              2
it), overflow set, ``irq_o`` high (record)
``err_uncorrected_o``, ``err_fatal_o`` high     e + 3              3
corrected count incremented (readable)          e + 3              3
threshold-reached flag, ``irq_o`` (threshold)   e + 4              4
=============================================== ================== =========================

A copy disagreement of the unit's own registers in cycle u (see Triplication) gives
``voter_err_o`` valid in cycle u + 1, that event in the input register of port 18 in u + 2
and the voters' bank's record in u + 3 (three edges; ``irq_o`` with the bank's record
interrupt enabled, the count of the bank in u + 4).

With the TCM raising its event 2 cycles after the RAM read (cycle 0 read, event in cycle 2), the
record is valid and ``irq_o`` high in cycle 4; the control core's interrupt register holds it
pending in cycle 5.

Register-write effects (a request accepted in cycle w, response in cycle w + 1):

* B_STATUS W1C, B_CTRL, B_CE_THRESH, B_CE_COUNT: the new value (for B_STATUS with the new
  ``seq``; for a stale clear the incremented EMU_STALE_CLEARS) is read by a request accepted in
  cycle w + 1 or later; ``irq_o`` follows a cleared valid or a changed record enable in cycle
  w + 1; ``err_*_o`` in cycle w + 2.
* The threshold-reached flag follows a write of B_CE_COUNT or B_CE_THRESH in cycle w + 2
  (``irq_o`` for the threshold in w + 2).
* A read accepted in cycle r returns the register values of cycle r (records and ``seq`` include
  the events of ``events_i`` up to cycle r - 2, counts up to r - 3). An event of ``events_i`` in
  cycle r - 1 or later that changes the record increments ``seq`` from cycle r + 1 or later, so a
  clear accepted in cycle w carrying the ``seq`` read in r is stale exactly when such an event
  changed the record in cycles r .. w - 1 of the bank stage (``events_i`` cycles r - 1 .. w - 2);
  an event of ``events_i`` in cycle w - 1 meets the clear in the same cycle (see above).
* The sequence number and the clear match are not on the event path: the latencies of the table
  above are unchanged (a TCM uncorrectable error is in the record 4 cycles and pending in the
  control core's ``mip`` 5 cycles after the RAM read).
* Reads have no side effects: a read of any register of either block, by any master (the debug
  system bus included), changes no state.

Registers (EMU block, shared segment, base ``EmuBase`` = 0x0020_2000)
======================================================================

Bank b (0..B-1) at 0x40 * b; decoded on ``addr[11:2]`` (a byte or halfword access reaches its
word; the strobes select the bytes written).

================== ============ ========= ===== ====== ==========================================
register           offset       reset     CC    others fields
================== ============ ========= ===== ====== ==========================================
B_STATUS[b]        0x00 + 0x40b 0         RW    RO     [0] valid (W1C), [2:1] severity, [7:3]
                                                       source, [10:8] hart, [11] overflow (W1C),
                                                       [23:16] record sequence number (RO; a
                                                       clear takes effect only when the write
                                                       carries it); other bits 0
B_ADDR[b]          0x04 + 0x40b 0         RO    RO     [31:0] address of the record
B_SYNDROME[b]      0x08 + 0x40b 0         RO    RO     [15:0] syndrome of the record
B_CE_COUNT[b]      0x0C + 0x40b 0         RW    RO     [15:0] corrected events, saturating;
                                                       a write sets the value
B_CE_THRESH[b]     0x10 + 0x40b 0         RW    RO     [15:0] threshold, 0 = off
B_CTRL[b]          0x14 + 0x40b 0x1       RW    RO     [0] record interrupt enable, [1] threshold
                                                       interrupt enable, [2] drive
                                                       ``err_uncorrected_o``
SUMMARY            0x800        0         RO    RO     [7:0] record valid of bank b at bit b,
                                                       [15:8] threshold reached of bank b at
                                                       bit 8 + b; bits of absent banks 0
EMU_STALE_CLEARS   0x804        0         RO    RO     [15:0] stale B_STATUS clears of all banks,
                                                       saturating; cleared by reset only
================== ============ ========= ===== ====== ==========================================

Access rules:

* "CC" is a request with ``master == RB_MST_CC``; "others" are ``RB_MST_CMP``, ``RB_MST_EXT`` and
  ``RB_MST_DBG``. A write by another master, or a write by the control core to a read-only
  register (B_ADDR, B_SYNDROME, SUMMARY, EMU_STALE_CLEARS), is ignored and answered with
  ``error = 0``.
* An offset that is not a register is answered with ``error = 1`` (read or write, any master):
  offsets 0x18..0x3C of a bank, banks b >= B (0x40 * B .. 0x7FF), and everything other than
  0x800 and 0x804 from 0x800 to 0xFFF.
* Bits outside the fields read 0 and ignore writes. Strobes: B_STATUS bit 0 is cleared only with
  strobe 0 and ``wdata[0]`` = 1, bit 11 only with strobe 1 and ``wdata[11]`` = 1, and either only
  with strobe 2 and ``wdata[23:16]`` equal to the sequence number (see Clear); B_CE_COUNT and
  B_CE_THRESH bytes 0 and 1 are written with strobes 0 and 1; B_CTRL with strobe 0.
* Responses: ``rdata`` = 0 for writes and for error responses.

Registers (error injection block, private segment, base ``InjectBase`` = 0x0021_5000)
=====================================================================================

One register INJ[k] at offset 4 * k for k = 0..K-1: ``InjItcm`` (0), ``InjDtcm0`` (1),
``InjDtcm1`` (2), ``InjIcData`` (3), ``InjIcTag`` (4), ``InjDcData`` (5), ``InjDcTag`` (6),
``InjCmpRfBase + h - 1`` (7 + h - 1) the register file of compute hart h = 1..N (N =
``Cfg.num_cmp_harts``); with the recovery unit (``Cfg.recovery``) then
``inj_rcv_log_base(Cfg) + h - 1`` (7 + N + h - 1) the recovery log of hart h,
``inj_rcv_ckpt_base(Cfg) + h - 1`` (7 + 2N + h - 1) its checkpoint file and
``inj_rcv_csr_base(Cfg) + h - 1`` (7 + 3N + h - 1) its checkpoint CSR words (recovery unit
chapter, Error injection). Without the recovery unit these 3N registers do not exist (no flop,
no logic) and K is 7 + N. Server-main (N = 4, recovery unit): INJ[0..6] the fixed arrays,
INJ[7..10] the register files, INJ[11..14] the logs, INJ[15..18] the checkpoint files,
INJ[19..22] the checkpoint CSR words, K = 23; bringup-min (N = 2, no recovery unit): K = 9. The
index functions are in ``idscp_pkg``.

Every store of the complex that holds check bits with its data and reports its own error events
has one of these registers: the TCM RAMs (with their spare rows), the cache data and tag arrays,
the compute register files and, with the recovery unit, each hart's log, checkpoint file and
checkpoint CSR words. The D-cache's fill buffers, line-write register and eviction buffer hold
codewords of the D-cache data array on their way into or out of it (encoded once, at the fill
beat, and decoded by the W stage, the store update or the write-back); they are no array of
their own, and a word flipped through ``InjDcData`` reaches the eviction buffer's decoder when
its dirty line is written back. The flop arrays without check bits (BTB, predictor, queues, the
held stores, the trace RAM) have none.

================== ============ ========= ===== ======== ========================================
register           offset       reset     CC    EXT, DBG fields
================== ============ ========= ===== ======== ========================================
INJ[k]             0x000 + 4k   0         RW    RO       [0] armed, [1] two, [8:2] bit_a,
                                                         [15:9] bit_b; other bits 0
================== ============ ========= ===== ======== ========================================

* ``inj_o[k]`` is the register's value (``armed``, ``two``, ``bit_a``, ``bit_b``), from flops.
* ``inj_done_i[k]`` in cycle d clears armed from cycle d + 1. The TCMs, the caches and the recovery
  unit's logs, checkpoint files and checkpoint CSR words pulse done in the cycle of the array write
  that takes the flip (the D-cache in the RAM write cycle that follows the load of its write
  register; a log in the RAM write cycle that follows the register-file write; the CSR words in
  the cycle of the copy write), so the array's next write, in cycle d + 1 or later, sees armed
  clear. A compute hart's register file (``InjCmpRfBase + h - 1``) pulses done
  from a flop in the cycle after the write w that takes the flip (d = w + 1): armed is still set in
  cycle d and the register file masks it then (a register write in cycle d is not flipped), so
  exactly one write takes the injection. A write of INJ[k] accepted in the same cycle d that writes
  byte 0 (strobe 0) wins: armed takes ``wdata[0]`` (re-arming is kept). A write in cycle d without
  strobe 0 leaves the clear by ``inj_done_i`` in effect. For a register file a write of INJ[k]
  accepted in cycle w itself is visible in cycle d and is then cleared by the done pulse like the
  old value: firmware re-arms after it has read armed clear.
* A write accepted in cycle w is visible on ``inj_o`` and to reads from cycle w + 1.
* Strobes, byte by byte: byte 0 holds armed, two and bit_a[5:0] (``wdata[7:2]``); byte 1 holds
  bit_a[6] (``wdata[8]``) and bit_b (``wdata[15:9]``).
* bit_a and bit_b are 7-bit codeword bit indices (0..127). The widest codeword is the I-cache
  data codeword (66 bits, indices 0..65), so every stored bit of every codeword is reachable;
  the numbering of each array is in its unit chapter (TCM, I-cache, D-cache, compute pipeline,
  recovery unit). An index past the array's codeword flips nothing (the write still takes the
  injection and pulses done).
* Offsets 4 * K and above are answered with ``error = 1``. A write whose ``master`` is not
  ``RB_MST_CC`` is ignored and answered with ``error = 1`` (the private-segment rule; the fabric
  normally denies it first). Reads by any master are answered.
* Responses: ``rdata`` = 0 for writes and error responses.

Triplication
============

Every register of the unit is an ``idscp_tmr_reg`` (``rtl/common``): three copies with keep
attributes, a bitwise majority vote and the voted value written back in every cycle, so a
one-copy upset is masked at once and rewritten at the next edge. The next-state logic is
single and reads only voted values. The unit has one clock and no clock crossing, hence no
synchronizer flop, and no array: every stored bit is in a triplicated register (no SECDED or
scrubbing is needed here).

Registers (instance paths below ``idscp_emu_top``; p = port 0..20, b = bank 0..B-1,
k = injection array 0..K-1; widths in bits):

======================================= ==== ===================================================
register                                bits loaded
======================================= ==== ===================================================
``gen_ev_q[p].u_ev_valid_q``            1    every cycle (control)
``gen_ev_q[p].u_ev_payload_q``          58   with a valid event (src, sev, hart, addr, syndrome)
``gen_bank[b].u_bank.u_rec_valid_q``    1    every cycle (control)
``gen_bank[b].u_bank.u_rec_ovf_q``      1    every cycle (control)
``gen_bank[b].u_bank.u_rec_sev_q``      2    when the winner is written into the record
``gen_bank[b].u_bank.u_rec_src_q``      5    same
``gen_bank[b].u_bank.u_rec_hart_q``     3    same
``gen_bank[b].u_bank.u_rec_addr_q``     32   same
``gen_bank[b].u_bank.u_rec_syndrome_q`` 16   same
``gen_bank[b].u_bank.u_seq_q``          8    when the record changes
``gen_bank[b].u_bank.u_ce_inc_q``       5    every cycle
``gen_bank[b].u_bank.u_count_q``        16   a B_CE_COUNT write or an increment
``gen_bank[b].u_bank.u_thresh_q``       16   a B_CE_THRESH write
``gen_bank[b].u_bank.u_ctrl_q``         3    a B_CTRL write with strobe 0
``gen_bank[b].u_bank.u_th_reached_q``   1    every cycle
``u_regs.u_stale_cnt_q``                16   every cycle
``u_regs.u_rsp_valid_q``                1    every cycle (control)
``u_regs.u_rsp_q``                      33   every cycle (rdata, error)
``u_inject.gen_inj[k].u_inj_q``         16   a write of INJ[k] or its done pulse
``u_inject.u_rsp_valid_q``              1    every cycle (control)
``u_inject.u_rsp_rdata_q``              16   every cycle (register bits [15:0])
``u_inject.u_rsp_error_q``              1    every cycle
``u_err_uncorrected_q``                 1    every cycle
``u_err_fatal_q``                       1    every cycle
``u_voter_err_q``                       1    every cycle
======================================= ==== ===================================================

Server-main (21 ports, 8 banks, 23 injection arrays): 1,239 (input registers) + 872 (banks,
109 each) + 50 (register block) + 386 (injection block: 16 per array and 18) + 3 = 2,550
triplicated bits, 7,650 flops, as ``lint/tmr_check.py`` counts them in the Yosys netlist of
``idscp_emu_top`` (``make elab-tmr TMR_TOPS=idscp_emu_top``: every flop is a copy of a
triplicated register, no bit lost a copy). Bring-up (2 banks, 9 arrays), from the table: 1,239
+ 218 + 50 + 162 + 3 = 1,672 bits, 5,016 flops.

Voter event. Each ``idscp_tmr_reg`` reports a copy disagreement of the cycle on its
``err_o``; the bank, the register block and the injection block OR theirs into one flag each,
and the top ORs these with the input registers', the error outputs' and its own into the
triplicated register ``u_voter_err_q``: one corrected event per cycle however many registers
disagree, in the cycle after the disagreement. An upset of ``u_voter_err_q`` itself is
reported by the next cycle's event. A one-copy upset of a register that does not load a new
value in that cycle (and of one that does: the copies load the same next state at the edge)
is seen at one edge and gives exactly one event. The event re-enters the unit through port 18
and is logged in the voters' bank (server-main bank 5, bring-up bank 1) and counted there as a
corrected event. Its path (``u_voter_err_q``, the input register of port 18, the bank's record)
is itself triplicated, so an upset anywhere in the intake or in a bank, the voters' bank
included, does not stop the event that reports it: it reaches the record three edges after the
disagreement. An event of the unit's voter in a cycle in which the bank takes another event
follows the intake rule (overflow).

Microarchitecture
=================

``idscp_emu_top`` registers the 21 event ports (valid bits reset, payload registers enabled by
valid). One ``idscp_emu_bank`` per bank computes, from the registered events, the bank-match vector
(a 4-bit table look-up and a 3-bit compare per port), the highest severity of the cycle (four
21-input ORs), the winner (lowest set bit of the candidates of that severity) and its payload
(one-hot AND-OR of 56 bits: source, hart, address, syndrome), the compare with the record and the
record, overflow and valid next state; this is the only logic between the input register and the
record. The number of corrected events (a 21-input population count) is registered and added to the
counter in the next cycle (17-bit add with saturation); the threshold compare of the counter is
registered once more. The sequence number is an 8-bit register per bank, loaded with its incremented
value when the record changes: the increment is computed from the flop, and the change is an OR of
the take signal, the overflow rise and the two matching clears of a set bit, so the event path gains
one OR and one multiplexer select. The clear match is an 8-bit equality of the write data with the
flop. The stale-clear counter is a 16-bit saturating increment in ``idscp_emu_regs``, fed by the
banks' stale flags (at most one per cycle). ``idscp_emu_regs`` decodes the EMU block, produces the
per-bank write commands and registers the read data. ``idscp_emu_inject`` holds the injection
registers. No RAM, no search loop, no divide.

Every register is triplicated (see Triplication): the vote adds one gate level (a
three-input majority) after every flop and the write-back a two-input multiplexer before it;
the OR of the copy disagreements (about 4,700 two-input XOR terms) ends in the one flop of
``u_voter_err_q``.

Files: ``idscp_emu_pkg.sv`` (record and control types, field positions), ``idscp_emu_bank.sv``,
``idscp_emu_regs.sv``, ``idscp_emu_inject.sv``, ``idscp_emu_top.sv``.

Assertions
==========

Top: every cycle with a copy disagreement is followed by a voter event; ``voter_err_o.valid`` known
out of reset. Each ``idscp_tmr_reg``: the copies agree unless ``err_o`` is high, and the voted value
is the state loaded at the previous edge. Per bank: the winner select is one-hot or zero and
non-zero exactly when an event of the bank is present; an event of the bank leaves the record valid
in the next cycle; two or more events, or an event meeting a valid record, leave overflow set in the
next cycle; an event of higher severity than the valid record leaves the record at the winner's
severity; the counter never decreases except by a write and never wraps; the sequence number changes
exactly in the cycles in which the record changes, by one; a stale clear removes no bit of the
record (the events of its cycle meet the record as it was); a stale clear increments the stale-clear
count unless it is saturated. Register blocks: handshake stability, exactly one response one cycle
after each request. Injection: ``inj_done_i[k]`` only while ``inj_o[k]`` is armed (the compute
register files: while armed or in the cycle after an armed cycle, since their done pulse follows the
flipped write by one cycle; the recovery logs, checkpoint files and checkpoint CSR words: while
armed, as the TCMs and caches).

Verification status
===================

Run for the revision with every register triplicated and the voter event:

* ``make lint.idscp_emu_top lint.idscp_top lint.idscp_top_bringup_min lint-format
  lint-structure`` (Verilator -Wall and slang, with and without ``IDSCP_BRINGUP_MIN``): clean.
  ``make elab.idscp_emu_top``: clean. ``make elab-tmr TMR_TOPS=idscp_emu_top``: 7,074 flops,
  2,358 triplicated bits, no flop outside a triplicated register, no bit with a missing copy.
* ``make test TESTS=emu`` (seeds 1, 2 and 3, both configurations): passes; see the test plan for
  the upset phase and its figures. With planted faults on copies of the RTL (server-main, seed
  1) the test fails: the voter event tied to 0 (the stub of the earlier revision), the banks'
  disagreements left out of the event, the event driven without its register (a cycle early),
  and every triplicated register reduced to one plain flop (copy a drives and is written back:
  an upset of the event input register's valid bit invents an event, counted in bank 1).
* ``make test TESTS="top_emu top_emu_seq top_emu_thresh top_emu_banks top_inject_reach"`` (the
  top-level bench; ``top_emu_thresh`` and ``top_emu_banks`` in both configurations): passes.
  ``top_emu`` measures 4 cycles from the RAM read of an uncorrectable ITCM, DTCM bank 0 and
  DTCM bank 1 word to the record and 5 to ``mip`` of the control core (limit 6).

``make synth SYNTH_TOP=idscp_emu_top`` (server-main, before placement, slow corner; run with 11
injection arrays, not rerun with the 23 of the recovery unit's registers; the complex's
synthesis at 64e99a4 includes the unit with 23): 44,662 cells (7,074
registers), worst setup slack 662.97 ps (register-bus request input to a bank's
corrected-error counter), worst register-to-register slack 1,188.67 ps (a port's payload input
register through the vote and the severity selection into a bank's record source) at 2,500
ps; the 250 ps margin holds without a change of the pipeline, and the latencies above are
unchanged.

Run for the revision that added the injection registers of the recovery unit's logs and
checkpoint files (then K = 19 in server-main, 9 in bring-up): ``make lint`` and ``make elab`` pass (``idscp_emu_top``: 7,458
flops, 2,486 triplicated bits, no flop outside a triplicated register); ``make test`` passes
``emu``, ``rb_fabric``, ``top_rb_unlisted`` (the new offsets listed, 4 * K and above answered
with error), ``top_emu_banks`` and ``top_errors`` in both configurations and ``top_emu``,
``top_emu_seq``, ``top_inject_reach``, ``top_rcv_ecc`` (errors planted through the new
registers; test plan, section Recovery unit, with its run), ``top_rcv_parity``, ``top_rcv_rc4``,
``top_rcv_seq``, ``top_rcv_full``, ``top_rtm_rollback`` and ``rcv_stq`` in server-main. Not run:
``make synth`` of the unit with the new registers.

Run for the injection registers of the checkpoint CSR words (K = 23 in server-main, 9 in
bring-up; revision 64e99a4): ``make lint`` passes; ``make elab-tmr TMR_TOPS=idscp_emu_top``:
7,650 flops, 2,550 triplicated bits, no flop outside a triplicated register; ``make test``
passes ``emu`` and ``top_rb_unlisted`` in both configurations (the reference model's K and the
unlisted-offset test follow the new count; ``emu`` with the old K fails in server-main at the
read of offset 0x04C) and ``top_emu``, ``top_inject_reach``, ``top_rcv_csr_inj`` (recovery unit
chapter, Verification status) in server-main.

At the top level ``top_sup_upset`` upsets one copy of bank 0's record address (test plan,
Supervision-unit upsets at the top level) and ``top_seu_sup`` draws upsets from the unit's
flops (test plan, Fault-injection samples). Not run: formal proof of the assertions. The EMU's
register-file injection register is not reached by a passing top-level test (``top_emu`` stops
before its register-file step); ``cmp_directed``, which checks the register-file done pulse, was
not run for this revision (the unit's injection block keeps its behaviour).
