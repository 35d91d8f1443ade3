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
  into a load or store access fault (cores) or SLVERR/DECERR (AXI subordinate: DECERR for holes,
  SLVERR for denied access).
* Writes to read-only registers are ignored without error; reads of write-only registers return 0.
* Byte strobes: registers honour strobes byte by byte; command registers act on any write.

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
T_ENABLE_LO[t]     0x200+0x20t  0         RW    RW*   RW    RW    bit i: source i enabled for t
T_ENABLE_HI[t]     +0x04        0         RW    RW*   RW    RW    bit i: source 32+i enabled for t
T_THRESHOLD[t]     +0x08        0         RW    RW*   RW    RW    [2:0]: only priorities above it
                                                                  are delivered
T_CLAIM[t]         +0x0C        0         RW    RW*   RW    RW    read: claim, [31] valid, [5:0]
                                                                  source of the highest-priority
                                                                  pending enabled source (lowest
                                                                  index on ties), clears its
                                                                  pending bit; write [5:0]: complete
================== ============ ========= ===== ===== ===== ===== ===================================

\* a compute hart may access only its own target block (t = its hart id); others: error.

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

\* a compute hart may write only its own compare and software-interrupt registers.

Error management unit (0x0020_2000)
-----------------------------------

Banks b = 0..B-1 (B = 8 in server-main, 2 in bringup-min) at 0x40 * b.

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
B_STATUS[b]        0x00 + 0x40b 0         RW    RO    RO    RO    [0] valid (W1C clears the
                                                                  record), [2:1] severity, [7:4]
                                                                  source, [10:8] hart, [11]
                                                                  overflow (W1C)
B_ADDR[b]          0x04         0         RO    RO    RO    RO    address of the recorded event
B_SYNDROME[b]      0x08         0         RO    RO    RO    RO    [15:0] syndrome
B_CE_COUNT[b]      0x0C         0         RW    RO    RO    RO    corrected events (saturating);
                                                                  write sets the value
B_CE_THRESH[b]     0x10         0         RW    RO    RO    RO    threshold interrupt when count
                                                                  reaches it (0 = off)
B_CTRL[b]          0x14         0x1       RW    RO    RO    RO    [0] record interrupt enable,
                                                                  [1] threshold interrupt enable,
                                                                  [2] drive uncorrected output
SUMMARY            0x800        0         RO    RO    RO    RO    [7:0] record valid per bank,
                                                                  [15:8] threshold reached per bank
================== ============ ========= ===== ===== ===== ===== ===================================

Bank assignment (server-main): 0 ITCM, 1 DTCM, 2 I-cache, 3 D-cache, 4 compute register files,
5 control-core and context-queue voters, 6 AXI bus errors, 7 firewall, watchdog and quiesce. With
fewer banks the groups fold modulo the bank count. Severity order for overwrite: fatal >
uncorrected > deferred > corrected; a new event overwrites a lower-severity record, otherwise sets
overflow. Fatal events always drive the fatal output.

Status and control (0x0020_3000)
--------------------------------

================== ============ ========= ===== ===== ===== ===== ===================================
register           offset       reset     CC    CMP   EXT   DBG   fields
================== ============ ========= ===== ===== ===== ===== ===================================
TCM                0x000        0         RO    RO    RO    RO    [0] TCM init done
IC_CTRL            0x010        0x1       RW    RO    RW    RW    [0] enable, [1] invalidate all
                                                                  (self-clearing command)
DC_CTRL            0x014        0x3       RW    RO    RW    RW    [0] enable, [1] prefetch enable,
                                                                  [2] invalidate all (command)
VOTER              0x020        0         RO    RO    RO    RO    control-core disagreement count
================== ============ ========= ===== ===== ===== ===== ===================================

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
================== ============ ========= ===== ===== ===================================

Context transfer queue (0x0021_2000)
------------------------------------

================== ============ ========= ===== ===== ===================================
register           offset       reset     CC    EXT,  fields
                                                DBG
================== ============ ========= ===== ===== ===================================
CONFIG             0x000        0         RW    RO    [7:0] destination hart mask (bit h),
                                                      [23:8] word count, [31] broadcast
PUSH               0x004        -         WO    -     push one data word (waits when full)
CMD                0x008        -         WO    -     [0] abort
STATUS             0x00C        0         RO    RO    [7:0] level, [8] busy, [9] done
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
SCRUB              0x010        0           RW    RO    [0] enable, [31:16] interval
================== ============ =========== ===== ===== =================================

Segment table (0x0021_4000)
---------------------------

================== ============ =========== ===== ===== =================================
register           offset       reset       CC    EXT,  fields
                                                  DBG
================== ============ =========== ===== ===== =================================
SEG[i]             0x000 + 4i   i | 1<<17   RW    RO    [11:0] AXI address bits [39:28],
                                                        [16] cacheable, [17] device,
                                                        [18] compute access enable
TIMEOUT            0x100        see AXI     RW    RO    AXI response timeout in cycles
                                chapter                 (0 = off)
================== ============ =========== ===== ===== =================================

Error injection (0x0021_5000)
-----------------------------

One register per protected array k (0 ITCM, 1 DTCM, 2 I-cache data, 3 I-cache tag, 4 D-cache
data, 5 D-cache tag, 6 compute register files): [0] armed (cleared by hardware after the next
write of the array), [1] double (flip two bits), [7:2] first bit, [13:8] second bit. CC RW, EXT
and DBG RO.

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

================== ============ ===================================================
register           offset       behaviour
================== ============ ===================================================
CTQ_POP            0x000        read: pop the next context word for this hart (waits
                                while empty; error after an abort or when the hart is
                                not a destination)
CTQ_STATUS         0x004        read: words available to this hart
HEARTBEAT          0x008        write: set this hart's heartbeat flag
================== ============ ===================================================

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
