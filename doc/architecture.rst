==========================
Idaho-SCP architecture
==========================

Idaho-SCP is a heterogeneous RISC-V system control core complex for the management island of a
server SoC. A small, fully protected control core (hart 0) supervises a fast compute core whose
harts (1..N) are protected only at their arrays. The control core hands contexts to the compute
harts through a triplicated context transfer queue, polices them with a watchdog in the always-on
domain, and restarts a misbehaving hart from a known-good context. This is the full/partial
heterogeneous protection scheme of the paper *RISC-V fault-tolerant soft processor with full and
partial heterogeneous dual-core protection*, turned into a product.

This chapter is the specification that the unit chapters, the register map and the tests are
written against. Unit internals are in ``doc/units/``; registers in ``doc/registers.rst``.

Block diagram
=============

::

                     +---------------------------- idscp_top ----------------------------+
   straps ---------->|  +--------------------+        +-------------------------------+  |
   APB debug ------->|  | control core (TMR) |        | compute core (idscp_cmp_core) |  |
   irq[63:0] ------->|  | RV32EMC, M/U, PMP  |        | 4 harts, RV32IMAC, 6 stages   |  |
                     |  | 4-stage interlocked|        | front end | pipeline          |  |
                     |  +--+-----+---+---+---+        | I-cache   | LSU + D-cache     |  |
                     |     |     |   |   |            +--+----+---+----+----+---+-----+  |
                     |   fetch data  rb rbp              |    |        |    |   |        |
                     |     |     |   |   |               |    |        |    |   | fast   |
                     |  +--v-----v---|---|---------------v----|--------v--+ |   | page   |
                     |  | TCM subsystem: ITCM 64 KB, DTCM 2 x 64 KB     | |   |        |
                     |  | SECDED, arbiters, firewall, AMO unit, scrubber| |   |        |
                     |  +-----------------^-----------------------------+ |   |        |
                     |                    |ext                             |   |        |
                     |  +---------------+ |   +--------------------------+ |   |        |
   AXI4 sub 32b ---->|  | AXI subordinate|+   | register bus fabric       |<+   |        |
                     |  +-------+-------+    | shared | private segment  |     |        |
                     |          +----------->+--+--+--+--+--+--+--+--+--+     |        |
                     |                          |  |  |  |  |  |  |  |        |        |
                     |               intc timer emu status runctl wdt ctq seg |        |
                     |  +---------------------------------------------+       v        |
   AXI4 mgr 64b <----|  | AXI manager: 8 sources, 8 outstanding,      |  CTQ, heartbeat |
                     |  | segment table, timeout, poison              |                 |
                     |  +---------------------------------------------+                 |
   clk_aon domain    |  watchdog (always on) <== handshake ==> private register port    |
                     +-------------------------------------------------------------------+

Configurations
==============

One top level, ``idscp_top``, takes one parameter ``Cfg`` of type ``idscp_cfg_pkg::cfg_t``.
Every size and count in the RTL is derived from it; ``cfg_check()`` rejects illegal values at
elaboration. Two values are shipped:

=========================== ================ ===============
parameter                   server-main      bringup-min
=========================== ================ ===============
compute harts               4                2
ITCM                        64 KB            4 KB
DTCM (two banks)            128 KB           4 KB
I-cache                     16 KB, 2-way     1 KB, direct
D-cache                     16 KB, 2-way     1 KB, direct
cache line                  32 bytes         32 bytes
gshare counters             512              128
BTB entries                 32               8
return stack per hart       4                4
fetch buffer per hart       2 x 64 bits      2 x 64 bits
context queue entries       16               4
MSHRs                       4                2
store buffer entries        8                8
error record banks          8                2
interrupt sources           64               16
priority levels             7                7
control-core PMP regions    4                4
AXI outstanding             8                8
Zba, Zbb, Zbc, Zbs          on               off
AXI exclusives              on               off
instruction trace           on, 8 KB RAM     off
performance monitors        on               off
checkpoint and rollback     on, 32-entry     off
                            log per hart
memory self-test, remap     on               off
architectural clock gating  on               off
redundant-thread mode       on, 16-entry     off
                            LVQ and 8-entry
                            SCQ per pair
write-back D-cache          on               off
=========================== ================ ===============

The last nine rows are features of the next release, each a field of ``cfg_t`` (``zb_ext``,
``axi_exclusive``, ``trace`` with ``trace_ram_bytes``, ``zihpm``, ``recovery`` with
``rcv_log_entries``, ``mbist``, ``clock_gating``, ``rtm`` with ``rtm_lvq_entries`` and
``rtm_scq_entries``, ``wb_dcache``); a disabled feature leaves no logic.
bringup-min is the smallest configuration and the one that is laid out and run at gate level,
so it leaves every optional feature out.

Memory self-test (``Cfg.mbist``, memory self-test chapter ``doc/units/mbist.rst``): a controller
runs March C- and a checkerboard on the raw codewords of every TCM, cache, checkpoint, recovery
log and trace RAM, all tested arrays in parallel, started by the strap ``mbist_strap_i`` at reset
or from the debug port while the control core is held by the boot hold; per array it reports
pass or fail with the first failing address, bit and element, readable through the debug port
and by the control core. A failed TCM row is repaired by a row-remap register that serves it
from a spare row of flops. The field is on in server-main and off in bringup-min.

Clocks and resets
=================

* ``clk_core``: 400 MHz (2.5 ns) for everything but the watchdog. ``clk_aon``: 100 MHz for the
  watchdog. The two clocks are asynchronous.
* Every crossing uses a common cell: ``idscp_sync`` (two-flop synchronizer, single bits and
  interrupt inputs), ``idscp_cdc_handshake`` (request/acknowledge with data held stable: watchdog
  register port, kick, heartbeat, timeout events) and ``idscp_reset_sync``.
* ``rst_core_ni`` and ``rst_aon_ni`` are active low, asserted asynchronously and released
  synchronously inside the block through ``idscp_reset_sync``.
* A compute-hart restart is a synchronous soft reset of that hart driven by the run controller,
  never a derived asynchronous reset.

Clock gating
============

With ``Cfg.clock_gating`` (server-main; bring-up has no gate and no enable logic) the common
clock-gate cell ``idscp_clock_gate`` stops the clock of five groups of flops while they cannot
change. The gating is invisible to the architecture: every enable is a superset of the writes of
the flops it gates, so the first edge after a wake event is the edge of the first write, and no
latency of the complex changes. The unit chapters give each gate's flops, enable, wake-up and
assertion; the test plan's section Clock gating measures them.

================================ ========================================== ======================
gated flops                      enable (from rising-edge flops)            closed while
================================ ========================================== ======================
register file of compute hart h  reset or restart walk, recovery restore    the hart has no
(``idscp_cp_regfile``)           write, live instruction of h in W,         register write:
                                 abstract access on h                       asleep, held, halted,
                                                                            stopped, between its W
                                                                            cycles
fetch-buffer entries and         the reset asserted, h may fetch            out of reset, the hart
residue, return-stack entries of (``fetch_en``), a block of h in F2 or in   may not fetch and
hart h (``idscp_fe_fetch_buf``,  the ITCM fetch pipeline, a return-stack    nothing of it is in
``idscp_fe_ras``)                update of h                                flight
divider datapath                 a divide in X, or the unit between its     idle, or holding a
(``idscp_cp_div``)               operand and sign steps                     result
fill buffer of MSHR entry i      entry valid and its line not complete      the entry is free, or
(``idscp_dc_mshr``)                                                         its line waits
                                                                            complete
debug module registers           the reset asserted, an APB access cycle    out of reset, no
(``idscp_dm_hart`` per hart,     (``pready_o``), or the block's own         debugger attached
``idscp_dm_sba``)                activity: halt on restart armed or         (debug chapter)
                                 pending, abstract access in flight, resume
                                 pulse, system bus access in flight
================================ ========================================== ======================

* Timing: the cell captures its enable while ``clk_i`` is low (the ASAP7 ICG cell with
  ``IDSCP_ASAP7_MACROS``, a falling-edge flop in the behavioural model, which has no latch), so
  an enable computed in cycle t gates the edge that ends t. Every enable is formed from flops of
  the rising edge through a few gates (a compare of a hart index, a state decode, ORs), well
  inside the first half of the cycle.
* Scan test: ``test_en_i`` of ``idscp_top`` goes to every gate and forces it open.
* Reset: the gates in front of flops with an asynchronous reset (front end, debug module) are
  open while the reset is asserted, so every flop behind them takes its reset, at a clock edge
  too when the reset is low from power-up without a falling edge (a simulator then takes an
  asynchronous reset only at an edge); the reset term falls from the reset synchronizer's flop,
  and its asynchronous rise reaches a gate whose flops are already held in reset. The other
  gated flops have no reset and are written before they are read (the register file's walk after
  reset runs with its gate open); their gates have no reset term.
* Never gated: the control core, the context queue and the supervision units (watchdog, run
  controller, error management unit, interrupt controller, the register bus's private segment
  and status block). Their flops are triplicated with the voted value written back at every
  edge, which scrubs an upset in one copy; a stopped clock would stop that write-back and let
  upsets pile up in the copies. The shared pipeline registers, the caches, the TCMs, the AXI
  ports and the debug module's APB port are not gated either.

Harts
=====

Hart 0 is the control core. Harts 1..N are the compute harts (``mhartid`` = index). "Per hart" in
the interrupt controller and the debug module means all N+1 harts. Inside the compute core,
per-hart arrays are indexed by ``h = hart_id - 1``.

The compute harts implement RV32IMAC with Zicsr and Zifencei in machine mode, and with
``zb_ext`` (server-main) the bit-manipulation extensions Zba, Zbb, Zbc and Zbs: misa reads
``0x4000_1107`` with them and ``0x4000_1105`` without, as Spike reports for the ISA strings
``rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs`` and ``rv32imac_zicsr_zifencei``. Their programs are
compiled with ``-march=rv32imac_zicsr_zifencei`` (every configuration) or
``-march=rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs`` (configurations with ``zb_ext``), ``-mabi=ilp32``;
the compute pipeline chapter (section Bit manipulation) gives the instructions and their
latencies. The control core is RV32EMC with Zicsr and Zifencei in both configurations.

Units and interfaces
====================

================ ======================= =====================================================
folder           top module              unit
================ ======================= =====================================================
rtl/pkg          (packages)              configuration, RISC-V encodings, interfaces, AXI,
                                         register map
rtl/common       ``idscp_*``             TMR register and voter, synchronizers, handshake CDC,
                                         FIFO, arbiters, RAM and clock-gate wrappers, SECDED,
                                         parity, assertion macros; ``idscp_clock_gate``:
                                         ``clk_o`` pulses when ``en_i`` or ``test_en_i`` was
                                         high at the falling edge before; ``en_i`` comes from
                                         rising-edge flops and must not change while ``clk_i``
                                         is low
rtl/ctrl_core    ``idscp_cc_core``       control core, RV32EMC, fully triplicated
rtl/cmp_frontend ``idscp_fe_top``        compute front end
rtl/cmp_pipeline ``idscp_cp_top``        compute decode, issue, execute, commit
rtl/icache       ``idscp_ic_top``        instruction cache
rtl/dcache       ``idscp_dc_top``        load-store unit, store buffer and data cache
rtl/tcm          ``idscp_tcm_top``       ITCM and DTCM controllers
rtl/axi          ``idscp_axim_top``,     AXI4 manager (64-bit) and subordinate (32-bit)
                 ``idscp_axis_top``
rtl/regbus       ``idscp_rb_fabric``     register bus: shared and private segments
rtl/runctl       ``idscp_rc_top``        hart run controller
rtl/recovery     ``idscp_rcv_top``       checkpoint and rollback of every compute hart: log,
                                         SECDED checkpoint file, held stores
                                         (``Cfg.recovery``; inside ``idscp_cp_top``); the
                                         redundant-thread mode of hart pairs: load value and
                                         store compare queues, register-write signatures
                                         (``Cfg.rtm``)
rtl/trace        ``idscp_trace_top``     instruction trace: an E-Trace branch-trace encoder
                                         per hart, funnel, trace RAM and system-memory sink
                                         (``Cfg.trace``)
(rtl/common)     ``idscp_mbist_ctrl``,   memory built-in self-test of every RAM array: one
                 ``idscp_mbist_collar``  controller in ``idscp_top``, one collar per array in
                                         its unit; TCM row remap onto a spare row
                                         (``Cfg.mbist``)
rtl/top          ``idscp_top``,          the complex; the compute core with its caches; the
                 ``idscp_cmp_core``,     compute fetch unit (front end and I-cache)
                 ``idscp_cmp_fetch``
================ ======================= =====================================================

All internal interfaces are packed structs of ``idscp_pkg`` (and ``idscp_cmp_pkg`` inside the
compute core). A request is a valid/ready pair around the request struct; a response is valid
only and is never back-pressured.

TCM port
  master class (control core, external, compute, scrubber), hart, address, operation (read,
  write, AMO, LR, SC), AMO function, byte enables, write data, tag; response: read data, poison,
  error, SC result, tag. The port is 64 bits wide and lane aligned: byte *i* of the data belongs
  to address ``{addr[31:3], i}``. The response is valid exactly ``TcmRspLatency`` = 2 cycles after
  the grant cycle, from a flop, for every master.

Memory port (into the AXI manager)
  source (control-core fetch, control-core data, I-cache, D-cache fill and prefetch, store
  buffer, compute uncached load, debug), hart, epoch, tag, 32-bit address, burst (single beat or
  4-beat wrapping line refill, critical doubleword first), size, privilege and instruction
  attributes, write data and strobes. Response beats carry the same identification, read data,
  last, error and poison. The AXI ID is ``{source, hart, epoch, tag}``.

Register bus
  master, hart, address, write, strobes, data; response: data, error. Each accepted request gets
  exactly one response, in order. The shared segment is reachable by all masters; the private
  segment is wired only to the control core's data port and, read only, to the AXI subordinate
  and the debug system bus.

Error event
  source, severity, hart, address, syndrome; at most one event per source per cycle into the
  error management unit.

Retire interface
  per retired instruction or taken trap: hart, PC, instruction, destination register and value,
  memory address, data and byte enables, trap flag and cause, privilege, and the trap value
  (``mtval``) of a trap; with ``Cfg.recovery`` a rollback record (``rollback`` = 1) that undoes
  the hart's last records (recovery unit chapter). Testbenches read it; the instruction trace
  encoders (``rtl/trace``) consume it.

Debug access
  per hart: halt request, resume, step, halted status and cause, an abstract register and CSR
  access that works only on a halted hart, and four triggers (execute, load, store address match
  with mask; action halt or breakpoint).

Run control
  per compute hart: run (fetch enable; wake on the next cycle), quiesce request, restart pulse
  with restart PC, epoch, rollback command pulse (``Cfg.recovery``); status: running, sleeping,
  parked, quiesced, halted.

Address map
===========

The map is 32 bits and identical for both cores.

============ ========================= ======== =============== ================ ==============
region       address range             control  compute harts   AXI subordinate, contents
                                       core                     debug
============ ========================= ======== =============== ================ ==============
ITCM         0x0000_0000 (1 MB win.)   RWX      RX (writes:     RW               64-bit rows,
                                                access fault)                    2 SECDED lanes
DTCM         0x0010_0000 (1 MB win.)   RW       RW except the   RW               two banks
                                                private window
shared regs  0x0020_0000 - 0x0020_FFFF RW       RW per register RW               intc, timer,
                                                                                 EMU, status,
                                                                                 heartbeat
private regs 0x0021_0000 - 0x0021_FFFF RW       access fault    read only        run control,
                                                                                 watchdog, CTQ,
                                                                                 TCM config,
                                                                                 segments,
                                                                                 injection
AXIS block   0x0022_0000 - 0x0022_0FFF -        -               RW               boot release
hole         rest of 0x0000_0000 -     fault    fault           DECERR
             0x003F_FFFF
fast page    0xFFFF_F800 - 0xFFFF_FFFF fault    RW              -                CTQ pop,
                                                                                 heartbeat
external     everything else           RWX      RWX if the      -                AXI manager
                                       uncached segment allows
============ ========================= ======== =============== ================ ==============

* An access inside a TCM window past the configured size is an access fault.
* External memory is 16 segments of 256 MB (address bits [31:28]). The segment table, programmed
  by the control core, maps each to AXI address bits [39:28] and holds its attributes: cacheable,
  device, and compute-access enable. After reset every segment maps to itself, is device memory and
  is closed to the compute harts.
* Compute code runs from the ITCM (through the TCM arbiter) or from cacheable external memory
  through the I-cache. TCMs are never cached.
* The fast page at the top of the map is reachable with x0-relative addressing
  (``lw a0, -2048(x0)`` pops the context queue).
* The control core fetches from the ITCM and, uncached, from external memory (boot ROM). Its reset
  vector is the ``boot_addr`` strap; with the ``boot_hold`` strap set it waits until the SoC
  writes the boot release register through the AXI subordinate.

Memory ordering
===============

Both cores follow RVWMO; the implementation is stronger:

* The control core performs its data accesses in program order: a full-word TCM store and every
  register-bus store are posted (they retire before they are performed, and are performed before
  any later access of the same port; a TCM store waits for the posted register-bus stores), and
  the TCM read of a load may be requested before the load's checks and then discarded. A TCM
  load may pass a posted register-bus store; FENCE waits for every posted store.
* A compute hart's loads and stores to normal memory are performed in program order per hart
  except that loads may bypass that hart's buffered stores to other doublewords. A hart's own
  loads see its buffered stores (forwarding, or waiting on partial overlap).
* A compute store becomes visible to the other harts when its write response returns OKAY
  (external memory) or when the TCM write is performed. Other harts' loads that overlap a buffered
  store wait until it is visible.
* ``FENCE`` on a compute hart completes when all of the hart's earlier stores are acknowledged.
  ``FENCE.I`` additionally invalidates the I-cache and refetches. On the control core ``FENCE.I``
  flushes its fetch buffer.
* Device (non-cacheable) accesses are issued only when the instruction is non-speculative (oldest
  of its hart), stay in order, and device stores are never merged.
* Atomics (AMO, LR/SC) on the DTCM are executed by the TCM subsystem's AMO unit, which orders
  every DTCM write and holds one reservation per compute hart. With AXI exclusives
  (``axi_exclusive``), LR.W, SC.W and AMOs to an external segment marked exclusive-capable in the
  segment table become AXI exclusive accesses of the hart's uncached port (the AMOs as an
  exclusive read-modify-write retried up to 16 times), after the cached copy of the line is
  invalidated (load-store unit chapter). Elsewhere they take a store/AMO access fault.

Error model
===========

Severities: *corrected*, *deferred* (poison: data marked bad, the consumer decides),
*uncorrected* (contained), *fatal*.

===================== ======================== ============ ==========================================
structure or bus      detection                severity     action and logging
===================== ======================== ============ ==========================================
ITCM, DTCM            SECDED (39,32) at read   corrected /  single: corrected on the fly, logged,
                                               uncorrected  queued for scrub write-back; double:
                                                            data returned poisoned, logged
I-cache tags, data    parity at lookup (F2)    corrected    line invalidated, refetched, logged
D-cache data          SECDED per word (W)      corrected /  single: corrected, logged; double:
                                               uncorrected  line invalidated, access replayed as a
                                                            miss, logged; in a dirty line (write-back
                                                            D-cache) the line is written back, the
                                                            word with WUSER poison, logged
                                                            uncorrected
D-cache tags          parity at lookup (M);    corrected /  line invalidated, access replayed; a
                      write-back D-cache:      uncorrected  dirty line with a correctable tag word is
                      SECDED over tag and                   written back and invalidated; an
                      dirty bit                             uncorrectable one loses the line, logged
                                                            uncorrected
compute register file word parity at read (D)  uncorrected  hart stopped before the instruction
                                                            commits, logged with the hart
control-core flops    TMR voter disagreement   corrected    scrubbed on the next edge, counted,
                                                            logged
context queue flops   TMR voter disagreement   corrected    scrubbed, logged
AXI read response     SLVERR, DECERR, RUSER    uncorrected  data poisoned; precise access fault for a
                      poison, timeout                       load or fetch that commits; logged
AXI write response    SLVERR, DECERR, timeout  uncorrected  imprecise: logged, bus-error local
                                                            interrupt to the hart
firewall              compute write to ITCM or uncorrected  not performed, precise store access fault,
                      private DTCM window                   logged
watchdog              stage-1, stage-2 expiry  uncorrected, timeout interrupt per hart; system reset
                                               fatal        request at stage 2
quiesce               timeout                  uncorrected  completion forced, logged
===================== ======================== ============ ==========================================

Poison: a poisoned fill is not allocated in a cache; a poisoned load takes a precise load access
fault on its hart only and only if it commits. An error is logged where it is detected, whether or
not a consumer uses the data: poison arriving for a load that a mispredict is flushing causes no
fault, the error is still logged and nothing is left allocated.

Performance targets
===================

The targets are the customer's figures at server-main. Each is measured by a test that prints the
figure and compares it with the target.

======================================== =========== =============================================
target                                   figure      measurement
======================================== =========== =============================================
4 harts, independent CRC32 loops from    >= 0.85     instructions retired by the 4 harts divided by
cache                                    aggregate   cycles over a steady-state window, code and
                                         IPC         data resident
1 hart alone on the same loop            >= 0.55 IPC same, other harts held
32-word context broadcast to 4 harts     <= 200      from the cycle the context queue accepts the
                                         cycles      configuration write to the cycle the last hart
                                                     fetches its restart PC
uncorrectable TCM error to control core  <= 6 cycles from the RAM read cycle of the bad word to the
                                                     record valid and mip pending
streaming loads, 20-cycle AXI latency    >= 4 bytes  four harts each streaming unrolled word loads
                                         per cycle   over its own cold buffer; bytes loaded by
                                                     retired loads / cycles from first issue to
                                                     last retire; AXI model: 20 cycles from AR
                                                     handshake to first R beat, no back-pressure;
                                                     the one-hart figure is reported too
======================================== =========== =============================================

The measured figures, and the make target that measured each, are in the README.

Timing
======

At 400 MHz on ASAP7 at the slow corner a 32-bit add takes 1.1 ns and a 16x16 multiply 1.5 ns of
the 2.5 ns cycle. The RTL therefore keeps one adder per stage, at most about 1 ns of logic after a
RAM macro output, SECDED correction and load alignment after the tag compare (not with it), the
interrupt priority search and the 64-source gateway pipelined, and the BTB compare and gshare read
in F1 with only the next-PC mux after them.
