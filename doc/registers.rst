=============
Register map
=============

All registers are 32 bits wide and word aligned. Offsets are from the block base; block bases and
offsets are the constants of ``rtl/pkg/idscp_regmap_pkg.sv``. Access columns: **CC** control core,
**CMP** compute harts, **EXT** AXI subordinate, **DBG** debug system bus. RW read/write, RO read
only, WO write only, W1S write one to set, W1C write one to clear, ``-`` not reachable.

Denied accesses:

* A compute access to the private segment, a write by EXT or DBG to the private segment, or any
  access to an unassigned block or offset returns a register-bus error. The requester turns it
  into a load or store access fault (cores) or SLVERR (AXI subordinate; its DECERR is for
  addresses outside every region it serves, AXI chapter).
* A register-bus response with error carries read data 0, whether a block or the fabric gives it.
* Writes to read-only registers are ignored without error; reads of write-only registers return 0.
* Byte strobes: registers honour strobes byte by byte; command registers act on any write. A
  byte or halfword access reaches the word that holds it, except in the TCM configuration block,
  which answers one at byte offset 1 to 3 with an error.

Shared segment (0x0020_0000)
============================

Interrupt controller (0x0020_0000)
----------------------------------

Sources 0..S-1 (S = 64 in server-main, 16 in bringup-min); targets 0..N (hart 0 is the control
core).

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
PRIO[s]            0x000 + 4s   0         RW    RO    RW    RW    [2:0] priority 1..7, 0 = never
                                                                  delivered
PENDING[w]         0x100 + 4w   0         RO    RO    RO    RO    bit i: source 32w+i pending
EDGE[w]            0x180 + 4w   0         RW    RO    RW    RW    bit i: 1 = edge (rising),
                                                                  0 = level (high)
BUSERR             0x1C0        0         W1C   W1C*  W1C   W1C   bit h: store bus error of hart h
                                                                  (bit 0: a posted register-bus
                                                                  store of the control core; bits
                                                                  1..N: compute store buffer);
                                                                  drives the hart's local
                                                                  interrupt
T_ENABLE_LO[t]     0x200+0x20t  0         RW    RW*   RW    RW    bit i: source i enabled for t
T_ENABLE_HI[t]     +0x04        0         RW    RW*   RW    RW    bit i: source 32+i enabled for t
T_THRESHOLD[t]     +0x08        0         RW    RW*   RW    RW    [2:0]: only priorities above it
                                                                  are delivered
T_CLAIM[t]         +0x0C        0         RW    RW*   RW    RW**  read: claim, [31] valid, [5:0]
                                                                  source of the highest-priority
                                                                  pending enabled source above
                                                                  the threshold (lowest index on
                                                                  ties), which goes in service;
                                                                  write [5:0]: complete
================== ============ ========= ===== ===== ===== ===== ===================================

\* a compute hart may access only its own target block (t = its hart id); others: error. A
compute write to BUSERR clears only the writer's own bit (never bit 0). Slots of absent sources read 0; target
blocks t > N and unlisted offsets answer with error.

\** a DBG read of T_CLAIM returns the value a claim would return, with the same latency, but
claims nothing (see Registers with read side effects). Gateway, claim latency and races:
``doc/units/intc.rst``.

Timer (0x0020_1000)
-------------------

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
MTIME_LO           0x000        0         RW    RO    RW    RW    64-bit timer, counts clk_core
MTIME_HI           0x004        0         RW    RO    RW    RW
MTIMECMP_LO[h]     0x100 + 8h   all ones  RW    RW*   RW    RW    mtip of hart h = mtime >= cmp
MTIMECMP_HI[h]     0x104 + 8h   all ones  RW    RW*   RW    RW
MSIP[h]            0x200 + 4h   0         RW    RW*   RW    RW    [0]: msip of hart h
================== ============ ========= ===== ===== ===== ===== ===================================

\* a compute hart may write only its own compare and software-interrupt registers; its write to
another hart's slot answers with error (reads are allowed). Compute writes to MTIME are ignored.
Slots of harts h > N answer with error.

Error management unit (0x0020_2000)
-----------------------------------

Banks b = 0..B-1 (B = 8 in server-main, 2 in bringup-min) at 0x40 * b. The unit chapter
(``doc/units/emu.rst``) gives the intake rule, the same-cycle rules and the latencies.

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
B_STATUS[b]        0x00 + 0x40b 0         RW    RO    RO    RO    [0] valid (W1C clears the
                                                                  record), [2:1] severity, [7:3]
                                                                  source, [10:8] hart, [11]
                                                                  overflow (W1C), [23:16] record
                                                                  sequence number (RO); a clear
                                                                  acts only when its [23:16]
                                                                  equal the sequence number
B_ADDR[b]          0x04 + 0x40b 0         RO    RO    RO    RO    address of the recorded event
B_SYNDROME[b]      0x08 + 0x40b 0         RO    RO    RO    RO    [15:0] syndrome
B_CE_COUNT[b]      0x0C + 0x40b 0         RW    RO    RO    RO    [15:0] corrected events
                                                                  (saturating); write sets the value
B_CE_THRESH[b]     0x10 + 0x40b 0         RW    RO    RO    RO    [15:0] threshold interrupt when
                                                                  count reaches it (0 = off)
B_CTRL[b]          0x14 + 0x40b 0x1       RW    RO    RO    RO    [0] record interrupt enable,
                                                                  [1] threshold interrupt enable,
                                                                  [2] drive uncorrected output
SUMMARY            0x800        0         RO    RO    RO    RO    [7:0] record valid per bank,
                                                                  [15:8] threshold reached per bank
EMU_STALE_CLEARS   0x804        0         RO    RO    RO    RO    [15:0] ignored (stale) B_STATUS
                                                                  clears of all banks, saturating;
                                                                  cleared by reset only
================== ============ ========= ===== ===== ===== ===== ===================================

Writes by CMP, EXT and DBG are ignored without error; other offsets (0x18..0x3C of a bank, banks
b >= B, 0x808..0xFFF) return an error.

The sequence number is incremented in every cycle in which the record changes (an event written,
an overwrite by higher severity, overflow set, a clear that takes effect). A B_STATUS write that
clears valid or overflow must carry, with strobe 2, the sequence number read from B_STATUS in
bits [23:16]; otherwise it is stale: the record is left as it is and EMU_STALE_CLEARS counts it.
An event that changed the record after the control core's read therefore stays in the record.

Bank of each error source (``Cfg.emu_bank_of_src``):

============================ ========================= =========================
source (``err_src_e``)       bank, server-main         bank, bringup-min
============================ ========================= =========================
0 ITCM                       0                         0
1 DTCM                       1                         0
2 I-cache                    2                         0
3 D-cache                    3                         0
4 compute register files     4                         0
5 control-core voters        5                         1
6 context-queue voters       5                         1
7 AXI manager                6                         1
8 firewall                   7                         1
9 watchdog                   7                         1
10 quiesce time-out          7                         1
11 AXI subordinate           6                         1
12 watchdog voters           5                         1
13 run-controller voters     5                         1
14 EMU voters                5                         1
15 interrupt-ctrl voters     5                         1
16 register-bus voters       5                         1
17 compute-hart recovery     4                         1
18 redundant-thread mismatch 4                         1
19..31 (not assigned)        7                         1
============================ ========================= =========================

Severity order for overwrite: fatal > uncorrected > deferred > corrected. Per bank and cycle the
highest-severity event (lowest event port on a tie) competes with the record: it is written into
an empty record, overwrites a valid record of lower severity (and sets overflow), and otherwise
sets overflow; every other event of the bank in that cycle sets overflow; every corrected event
is also counted. A clear (W1C) that matches the sequence number acts before the events of the
same cycle, so an event meeting a clear is recorded. Fatal records always drive the fatal output.

Status and control (0x0020_3000)
--------------------------------

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
TCM                0x000        0         RO    RO    RO    RO    [0] TCM initialisation done
IC_CTRL            0x010        0x1       RW    RO    RW    RW    [0] I-cache enable, [1] invalidate
                                                                  all (command, reads 0), [2] check
                                                                  walk (command, reads 0), [3]
                                                                  check walk busy (RO)
DC_CTRL            0x014        0x3       RW    RO    RW    RW    [0] D-cache enable, [1] prefetch
                                                                  enable, [2] invalidate all
                                                                  (command, reads 0; discards
                                                                  dirty lines), [3] clean all,
                                                                  [4] flush all (commands, read 0),
                                                                  [8] clean/flush busy (RO)
DC_SCRUB           0x018        0         RW    RO    RW    RW    [0] D-cache scrubber enable,
                                                                  [31:16] interval in cycles
                                                                  (below 16 acts as 16);
                                                                  write-back D-cache only
VOTER              0x020        0         RO    RO    RO    RO    [31:0] control-core voter
                                                                  disagreement count
================== ============ ========= ===== ===== ===== ===== ===================================

* Every field is in byte 0: a write changes the fields only with byte strobe 0.
* A command bit written as 1 starts the invalidation of the whole cache (a one-cycle pulse to the
  cache, in the cycle after the write); writing 0 does nothing. The enable and prefetch bits are
  written by the same write.
* DC_CTRL[3] (clean all) and DC_CTRL[4] (flush all) exist with ``Cfg.wb_dcache`` only: written as
  1 they start the D-cache's walk that writes every dirty line back (flush all also invalidates
  every line), by a one-cycle pulse to the cache in the cycle after the write. DC_CTRL[8] is 1
  from that pulse cycle (a read accepted in the cycle after the write already returns 1) until
  the walk has ended and every write-back is acknowledged. A command written while busy (the
  pulse cycle included) is ignored; written together, flush all wins. DC_SCRUB exists with
  ``Cfg.wb_dcache`` only and takes each byte with its strobe (byte 0: enable; bytes 2 and 3:
  interval). Without ``Cfg.wb_dcache`` DC_CTRL[3], [4] and [8] read 0 and ignore writes, and
  offset 0x018 is not assigned (register-bus error). Behaviour: D-cache chapter, section
  Write-back segments.
* IC_CTRL[2] written as 1 starts the I-cache check walk (a one-cycle pulse to the cache in the
  cycle after the write): every valid line of every way is read through the parity checks, a
  failing way is invalidated and logged as a corrected I-cache error (instruction cache chapter,
  Check walk). IC_CTRL[3] is 1 from the cycle of that pulse until the last word is checked; a
  read accepted in the cycle after the write already returns 1. A check command while the walk
  runs is ignored. Fetches wait while the walk runs (about 4 x sets cycles).
* A compute-hart write is ignored without error; writes to TCM and VOTER are ignored without
  error. Any other offset in the block returns a register-bus error.
* TCM and VOTER show the inputs of the block in the cycle of the read.

Heartbeat (0x0020_4000)
-----------------------

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
SET                0x000        -         RO    WO    RO    RO    any compute write sets the flag of
                                                                  the writing hart (from the master
                                                                  id, not the data)
FLAGS              0x004        0         RO    RO    RO    RO    bit h: heartbeat flag of hart h
================== ============ ========= ===== ===== ===== ===== ===================================

SET reads return 0; writes by other masters are ignored. FLAGS is the always-on flag register
synchronized to clk_core (three to four clk_core cycles old). The fast-page HEARTBEAT write sets the same
flag. Details: ``doc/units/wdt.rst``.

Private segment (0x0021_0000)
=============================

Reached only by the control core's data port (RW) and, read only, by EXT and DBG.

Run controller (0x0021_0000)
----------------------------

================== ============ ========= ===== ===== ===================================
register           offset       reset     CC    EXT,  fields
                                                DBG
================== ============ ========= ===== ===== ===================================
RUN                0x000        0         RW    RO    bit h: fetch enable of hart h (held
                                                      after reset)
RESTART            0x004        0         W1S   RO    bit h: quiesce and restart hart h;
                                                      reads 1 while its sequence runs
ROLLBACK           0x008        0         W1S   RO    bit h: roll hart h back to its
                                                      checkpoint (``Cfg.recovery`` only,
                                                      else not a register); reads 0
QUIESCE_TIMEOUT    0x00C        0x400     RW    RO    cycles before a quiesce is forced
EVENT              0x010        0         W1C   RO    bit h: restart of hart h done,
                                                      bit 8+h: quiesce timeout of hart h
RESTART_PC[h]      0x040 + 4h   0         RW    RO    restart PC of hart h, bit 0 reads 0
STATUS[h]          0x080 + 4h   0         RO    RO    [0] running, [1] sleeping, [2] parked,
                                                      [3] quiesced, [4] halted, [5] restarting
================== ============ ========= ===== ===== ===================================

Watchdog (0x0021_1000, always-on domain)
----------------------------------------

================== ============ ========= ===== ===== ===================================
register           offset       reset     CC    EXT,  fields
                                                DBG
================== ============ ========= ===== ===== ===================================
CTRL               0x000        0         RW    RO    [0] enable, [1] lock (set only;
                                                      configuration read only until reset)
KICK               0x004        -         WO    -     any write: restart the count, clear
                                                      the heartbeat flags
STAGE1             0x008        0xFFFF    RW    RO    stage-1 limit in clk_aon cycles
STAGE2             0x00C        0xFFFFF   RW    RO    stage-2 limit in clk_aon cycles
MONITOR            0x010        0         RW    RO    bit h: hart h monitored
FLAGS              0x014        0         RO    RO    bit h: heartbeat flag of hart h
STATUS             0x018        0         W1C   RO    bit h: stage-1 timeout of hart h,
                                                      bit 31: stage-2 expired
RESET_CAUSE        0x01C        0         W1C   RO    bit h: hart h monitored and without
                                                      its heartbeat flag at a stage-2
                                                      expiry (W1C), [23:16] watchdog
                                                      resets, saturating at 255 (a write
                                                      with any 1 in [23:16] clears it),
                                                      bit 31: stage-2 expiry (W1C)
================== ============ ========= ===== ===== ===================================

An access crosses to the always-on domain and takes about 16 to 22 clk_core cycles. With lock
set, writes to CTRL, STAGE1, STAGE2 and MONITOR are ignored until the always-on reset. Stage-1
expiry sets STATUS bit h for every monitored hart h without its flag; stage-2 expiry requests the
system reset. Every register of the block is in the always-on domain: ``rst_core_ni`` leaves
them unchanged (and the counter counting), only ``rst_aon_ni`` (power-on) resets them.
RESET_CAUSE counts a watchdog reset when the reset request falls because the always-on domain
sees the core domain in reset; firmware reads and clears it after boot. A bit set or a count at
the same clk_aon edge as a clearing write wins. Details: ``doc/units/wdt.rst``.

Context transfer queue (0x0021_2000)
------------------------------------

Behaviour, states and latencies are in ``doc/units/ctq.rst``. Every access is accepted at once
and answered in the next cycle (the block never holds the private port). No read of the block
has a side effect, for any master.

================== ============ ========= ===== ===== ===================================
register           offset       reset     CC    EXT,  fields
                                                DBG
================== ============ ========= ===== ===== ===================================
CONFIG             0x000        0         RW    RO    [7:0] destination hart mask (bit h =
                                                      hart id h), [23:8] word count, [31]
                                                      broadcast, [30:24] read as 0. Write:
                                                      starts a transfer; error and no
                                                      effect while busy, or when the mask is
                                                      0, has bit 0 set or names a hart that
                                                      does not exist
PUSH               0x004        -         WO    -     push one data word (bytes without
                                                      strobe pushed as 0); never held: on a
                                                      full queue error, not queued, sets
                                                      STATUS.overflow; error and dropped
                                                      past the word count or with no
                                                      transfer running
CMD                0x008        -         WO    -     [0] abort (any state, also clears
                                                      overflow), [1] acknowledge done (DONE
                                                      to IDLE), [2] clear overflow; each
                                                      needs strobe 0
STATUS             0x00C        0         RO    RO    [7:0] level, [8] busy, [9] done,
                                                      [10] aborted, [11] overflow (sticky),
                                                      [31:16] words still to be pushed
================== ============ ========= ===== ===== ===================================

TCM configuration (0x0021_3000)
-------------------------------

================== ============ =========== ===== ===== =================================
register           offset       reset       CC    EXT,  fields
                                                  DBG
================== ============ =========== ===== ===== =================================
PRIV_BASE          0x000        see TCM     RW    RO    private DTCM window base (byte
                                chapter                 offset in the DTCM)
PRIV_SIZE          0x004        see TCM     RW    RO    window size in bytes
                                chapter
LOCK               0x008        0           RW    RO    [0] lock (set only) base and size
STARVE             0x00C        16          RW    RO    anti-starvation limit in cycles
SCRUB              0x010        0           RW    RO    [0] enable (background walk and
                                                        demand write-back), [31:16]
                                                        interval: cycles from one
                                                        scrubber read's grant to the next
                                                        read request (values below 2
                                                        act as 2)
SCRUB_COUNT        0x014        0           RO    RO    words (32-bit lanes) written back
                                                        by the scrubber, saturating
SCRUB_POS          0x018        0           RO    RO    address of the next word the walk
                                                        reads (ITCM row address, or DTCM
                                                        word address)
REMAP[k]           0x020 + 4k   0           RW    RO    ``Cfg.mbist`` only: row remap of
                                                        TCM RAM k (0 ITCM, 1 DTCM bank 0,
                                                        2 DTCM bank 1) onto its spare
                                                        row: [0] enable, [16 +: RW] row
                                                        (RW = log2 of the RAM's rows: 13
                                                        ITCM, 14 DTCM bank in
                                                        server-main); a write loads the
                                                        spare row with the zero codeword
================== ============ =========== ===== ===== =================================

A write to SCRUB_COUNT or SCRUB_POS is ignored and answered with an error. Other bits of SCRUB
and REMAP read 0 and ignore writes. Without ``Cfg.mbist`` the REMAP offsets answer with an
error. Remap behaviour: memory self-test chapter (``doc/units/mbist.rst``).

Segment table (0x0021_4000)
---------------------------

================== ============ =========== ===== ===== =================================
register           offset       reset       CC    EXT,  fields
                                                  DBG
================== ============ =========== ===== ===== =================================
SEG[i]             0x000 + 4i   i | 1<<17   RW    RO    [11:0] AXI address bits [39:28],
                                                        [16] cacheable, [17] device,
                                                        [18] compute access enable,
                                                        [19] exclusive-capable: compute
                                                        LR.W, SC.W and AMOs become AXI
                                                        exclusive accesses (configurations
                                                        with AXI exclusives; otherwise
                                                        reads 0, writes ignored)
                                                        [20] write-back (with [16]:
                                                        compute stores update the D-cache
                                                        and are written back on eviction;
                                                        configurations with the write-back
                                                        D-cache; otherwise reads 0, writes
                                                        ignored)
TIMEOUT            0x100        see AXI     RW    RO    AXI response timeout in cycles
                                chapter                 (0 = off)
XTAB               0x104        0           RW    RO    timed-out ID table of the AXI
                                                        manager. Read: [4:0] entries in
                                                        use, [8] full, [20:16] held slots
                                                        (timed out with the table full).
                                                        Write [0] = 1 (strobe 0): retire
                                                        every entry and held slot, after
                                                        the SoC has reset the path
================== ============ =========== ===== ===== =================================

Error injection (0x0021_5000)
-----------------------------

One register per protected array k at offset 4 * k: 0 ITCM, 1 DTCM bank 0, 2 DTCM bank 1,
3 I-cache data, 4 I-cache tag, 5 D-cache data, 6 D-cache tag, 7 + h - 1 register file of compute
hart h (h = 1..N); with the compute harts' recovery unit (``Cfg.recovery``) also 7 + N + h - 1
the recovery log, 7 + 2N + h - 1 the checkpoint file and 7 + 3N + h - 1 the checkpoint CSR words
of compute hart h. K = 7 + N, plus 3N with the recovery unit: 23 registers in server-main
(11..14 the logs, 15..18 the checkpoint files, 19..22 the checkpoint CSR words, offsets 0x04C to
0x058), 9 in bringup-min. Offsets 4 * K and above return an error.

================== ============ =========== ===== ===== =================================
register           offset       reset       CC    EXT,  fields
                                                  DBG
================== ============ =========== ===== ===== =================================
INJ[k]             0x000 + 4k   0           RW    RO    [0] armed (cleared by hardware
                                                        when the array takes the flip),
                                                        [1] two (flip bit_b as well),
                                                        [8:2] bit_a, [15:9] bit_b
================== ============ =========== ===== ===== =================================

A write of byte 0 in the cycle of the array's done pulse wins: armed takes the written value.
The done pulse is in the cycle the array takes the flip (for a recovery log or checkpoint file
the RAM write cycle, for the checkpoint CSR words the cycle of the copy write: recovery unit
chapter, Error injection), except for the compute register
files, whose done pulse comes from a flop in the next cycle (EMU and compute pipeline chapters).
bit_a and bit_b are 7-bit codeword bit indices; the codeword numbering of each array is in its
unit chapter (the widest, the I-cache data codeword, has 66 bits, 0..65). An index past the
codeword flips nothing.

Compute core (0x0021_6000)
--------------------------

Present only in configurations with the compute harts' recovery unit (``Cfg.recovery``) or
performance monitors (``Cfg.zihpm``); without both its range is a hole. server-main has both
features, so the block is present there; bringup-min has neither and no block. Offsets 0x000 to
0x7FF hold the recovery registers, and 0x800 + 0x100 * (h - 1) the performance-monitor window of
compute hart h. A window of an absent feature, and any unassigned offset, answers with error.
The responder
takes a request in every cycle and answers in the next.

Performance-monitor window of compute hart h (``Cfg.zihpm``), at 0x800 + 0x100 * (h - 1), h =
1..N. Offsets below are from the window base; offsets not listed, and the windows of harts above
N, answer with error. Each register is the hart's CSR of the same name (compute pipeline
chapter, section Performance monitors): the same flops, resets (0 at reset and at a restart of
the hart), write rules and overflow rules. CC writes honour byte strobes; a CC write and the
hart's own CSR write of the same register in one cycle: the CSR write wins. CMP accesses are
denied (private segment).

================== ============== ====== ===== ===== =======================================
register           offset         reset  CC    EXT,  fields
                                               DBG
================== ============== ====== ===== ===== =======================================
MCYCLE             0x00           0      RW    RO    mcycle[31:0]
MCYCLEH            0x04           0      RW    RO    mcycle[63:32]
MINSTRET           0x08           0      RW    RO    minstret[31:0]
MINSTRETH          0x0C           0      RW    RO    minstret[63:32]
MCOUNTINHIBIT      0x10           0      RW    RO    [0] CY, [2] IR, [10:3] HPM3..HPM10
OVERFLOW           0x14           0      RO    RO    [10:3] OF of counters 3..10 (the OF bits
                                                     of MHPMEVENTH[K]), [13] LCOFIP (their
                                                     OR); other bits 0
MHPMCOUNTER[K]     0x20 + 8(K-3)  0      RW    RO    K = 3..10: mhpmcounterK[31:0]
MHPMCOUNTERH[K]    0x24 + 8(K-3)  0      RW    RO    mhpmcounterK[63:32]
MHPMEVENT[K]       0x60 + 8(K-3)  0      RW    RO    [3:0] EVENT
MHPMEVENTH[K]      0x64 + 8(K-3)  0      RW    RO    [31] OF, [30] MINH
================== ============== ====== ===== ===== =======================================

A window read returns the register's value at the start of the access cycle (the responder
registers it); a write takes effect at the end of the access cycle. The two halves of a counter
are read separately (read high, low, high again).

Recovery window (``Cfg.recovery``; behaviour in ``doc/units/recovery.rst``). Bit h of a bit field
belongs to compute hart h (bit 0 and bits above N read 0 and ignore writes); slots of harts above
N answer with error. L is ``Cfg.rcv_log_entries``.

================== ============== ========= ===== ===== =================================
register           offset         reset     CC    EXT,  fields
                                                  DBG
================== ============== ========= ===== ===== =================================
RCV_ENABLE         0x000          bits 1..N RW    RO    bit h: checkpointing of hart h
                                  set                   (taken at the hart's next start)
RCV_INTERVAL       0x004          L / 2     RW    RO    [6:0] records per interval, 0 =
                                                        none (255 at most); above L - 5
                                                        acts as L - 5; for a pair in
                                                        redundant-thread mode: records
                                                        between two load value queue
                                                        entries (0 acts as L - 5)
RCV_WDT_ENABLE     0x008          0         RW    RO    bit h: the watchdog stage-1
                                                        time-out of hart h rolls it back
RTM_CTRL           0x00C          0         RW    RO    bit p: pair p (harts 2p + 1 and
                                                        2p + 2) in redundant-thread mode;
                                                        a write changing bit p while a
                                                        hart of the pair is not stopped
                                                        leaves it and answers with error
                                                        (``Cfg.rtm`` only)
RTM_STATUS[p]      0x010 + 4 p    0         RO    RO    [7:0] mismatches (saturating),
                                                        [10:8] kind of the last mismatch
                                                        (0 none, 1 store, 2 access, 3
                                                        interrupt point, 4 sequence, 5
                                                        CSR, 6 register-write
                                                        signature),
                                                        [11] the pair's RTM_CTRL bit,
                                                        [18:12] LVQ entries in use,
                                                        [23:19] SCQ entries in use,
                                                        [31:24] lag (``Cfg.rtm`` only)
RCV_CKPT_PC[h]     0x100 +        0         RO    RO    checkpoint PC of the newest
                   0x10 (h - 1)                         commit point
RCV_STATUS[h]      0x104 +        0         RO    RO    [1:0] state (0 run, 1 commit, 2
                   0x10 (h - 1)                         rollback, 3 stopped), [2] active,
                                                        [3] trigger pending, [15:8]
                                                        rollbacks (saturating), [23:16]
                                                        log entries in use, [28:24] held
                                                        stores in use
================== ============== ========= ===== ===== =================================

Writes to the read-only registers are ignored and answered with an error; the other bits of the
RW registers read 0 and ignore writes. Without ``Cfg.rtm`` (bringup-min has no recovery window at
all) the offsets 0x00C to 0x01F answer with error; with it (server-main), the RTM_STATUS slots of
pairs above N / 2 - 1 do.

Memory self-test (0x0021_8000)
------------------------------

Present only with ``Cfg.mbist`` (server-main); without it the range is a hole. Read only for
every master that reaches the private segment: a write answers with an error and changes
nothing; offsets not listed answer with an error. The same registers are in the APB debug
port's window at 0x400 + offset, where MBIST_CTRL and MBIST_SEL are writable (memory self-test
chapter, ``doc/units/mbist.rst``, for the start rules and the timing). The responder takes a
request in every cycle and answers in the next. 0x0021_7000 stays a hole.

================== ============ ========= ===== ===== =====================================
register           offset       reset     CC    EXT,  fields
                                                DBG
================== ============ ========= ===== ===== =====================================
MBIST_CTRL         0x000        0         RO    RO    [0] start (reads 0), [1] all,
                                                      [5:4] algorithm: 0 March C-,
                                                      1 checkerboard, 2 both
MBIST_STATUS       0x004        0         RO    RO    [0] busy, [1] done, [2] fail,
                                                      [3] refused, [4] strap run,
                                                      [23:16] number of array indices (30)
MBIST_SEL          0x008        0         RO    RO    bit k: array k selected
RESULT[k]          0x010 + 8k   0         RO    RO    [0] present, [1] tested, [2] fail,
                                                      [31:16] word address of the first
                                                      failing read
FAIL_BIT[k]        0x014 + 8k   0         RO    RO    [8:0] lowest failing bit of that
                                                      read, [19:16] element (0..10),
                                                      [31] more failing reads
================== ============ ========= ===== ===== =====================================

k = 0..29 is ``idscp_mbist_pkg::mbist_array_e``: 0 ITCM, 1 and 2 DTCM banks 0 and 1, 3 and 4
I-cache tag ways 0 and 1, 5 and 6 I-cache data ways 0 and 1, 7 + 2b + w D-cache tag of bank b
way w, 11 + 2b + w D-cache data of bank b way w, 15 trace RAM, 16 + 2(h - 1) checkpoint file and
17 + 2(h - 1) recovery log of compute hart h (h = 1..7).

AXI subordinate block (0x0022_0000)
===================================

================== ============ ========= =============================================
register           offset       reset     fields
================== ============ ========= =============================================
BOOT_CTRL          0x000        0         [0] release the control core (EXT RW; set
                                          only); [1] boot-hold strap (RO)
================== ============ ========= =============================================

Hart fast page (0xFFFF_F800, compute harts only)
================================================

The hart is the requesting hart (filled in by hardware). Decoded on address bits [10:2]. A
wrong-direction access, another offset, or a request that is not from a compute hart 1..N is an
error (access fault). Each hart has its own waiting-pop slot: a pop waiting on an empty queue
delays only its own hart's fast-page accesses. Behaviour and latencies are in
``doc/units/ctq.rst``.

================== ============ ===================================================
register           offset       behaviour
================== ============ ===================================================
CTQ_POP            0x000        read: pop the next context word for this hart (waits
                                while empty; error after an abort, when the hart is
                                not a destination, when its words are exhausted, or
                                while the hart is restarted or quiesced)
CTQ_STATUS         0x004        read: [7:0] words available to this hart, [8] the
                                hart is a destination, [9] transfer aborted
HEARTBEAT          0x008        write: set this hart's heartbeat flag
================== ============ ===================================================

Debug module (APB debug port)
=============================

The APB4 debug port has its own 12-bit address space: the module block (identification, hart
count, halted summary) at 0x000, the system bus access block at 0x040, the instruction trace
window at 0x080..0x0FF (with ``Cfg.trace``; trace chapter ``doc/units/trace.rst``), one block
of 0x40 bytes per hart (hart 0 the control core) at 0x100 + 0x40 h and the memory self-test
window at 0x400..0x4FF (with ``Cfg.mbist``; memory self-test chapter ``doc/units/mbist.rst``). Fields, reset values and the access rules
are in the debug module chapter (``doc/units/debug.rst``); offsets and field positions are the
constants of ``rtl/debug/idscp_dm_pkg.sv``. The debug module's system bus reaches the register
segments as master DBG, with the rights of the DBG column above.

Registers with read side effects
================================

A read of a register changes no state, except for the registers of this table. The debug
system bus (master DBG) never changes state by a read: where a read has a side effect for the
other masters, a DBG read returns the value without the side effect.

================== ===================== =================================== ==========================
register           reached by            side effect of a read               read by DBG
================== ===================== =================================== ==========================
INTC T_CLAIM[t]    CC, CMP (own t),      claim: the returned source goes in  returns the same value
                   EXT, DBG              service (owner t), its pending bit  (valid and source, same
                                         clears (edge) or drops (level)      latency of 3 cycles),
                                                                             claims nothing: pending,
                                                                             in service and owner
                                                                             unchanged
Fast page CTQ_POP  CMP only (the         pop: the next context word of the   not reachable: the debug
                   requesting hart)      hart is taken from the queue        system bus answers a
                                                                             fast-page address with a
                                                                             bus error, no access
================== ===================== =================================== ==========================

Every other register was checked for read side effects and has none: a read returns the value
and changes nothing, for every master. In particular:

* EMU: B_STATUS and the other bank registers, SUMMARY and EMU_STALE_CLEARS; a record is cleared
  only by a write that carries the sequence number.
* Interrupt controller and timer: PENDING, BUSERR (W1C) and every other register but T_CLAIM.
* Status and control, heartbeat (a SET read returns 0 and sets nothing), run controller (EVENT
  is W1C), watchdog (STATUS and RESET_CAUSE are W1C, KICK acts on writes only; a read crosses
  to the always-on domain and back and changes nothing there), context transfer queue (STATUS;
  a read of PUSH or CMD returns 0 and pushes or commands nothing), TCM configuration, segment
  table, error injection, memory self-test (every master, the APB window included), AXI
  subordinate block, fast page CTQ_STATUS.

The debug module's own SB_DATA register (APB debug port) starts the next system-bus read when a
read of it is made with read on data set; that is the debug port's access mechanism, and the
system-bus read it starts is a DBG read with no side effect.

The fast page is reached only by the compute harts. The debug module's abstract accesses read
and write GPRs and CSRs and execute no loads, so a debugger pops a context word only by letting
a compute hart run.

CSRs
====

Both cores implement the machine-mode CSRs of the RISC-V privileged specification listed in their
unit chapters (``doc/units/ctrl_core.rst``, ``doc/units/cmp_pipeline.rst``). Project-specific:

============ ========= ===== ========================================================
CSR          address   core  fields
============ ========= ===== ========================================================
mvoterr      0xFC0     CC    RO: saturating count of cycles with a voter disagreement
mip/mie      0x344/304 CC    [16] EMU record or threshold, [17] CTQ done, [18] store
local bits                   bus error, [19] run controller event, [19+h] watchdog
                             timeout of hart h (h = 1..7)
mip/mie      0x344/304 CMP   [16] context hand-over, [17] store bus error
local bits
============ ========= ===== ========================================================
