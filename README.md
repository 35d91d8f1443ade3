# Idaho-SCP

Idaho-SCP is a heterogeneous RISC-V system control core complex for the management island of a
server SoC: a fully triplicated RV32EMC control core (hart 0) supervises a fine-grained
multithreaded RV32IMAC compute core (harts 1..N), with SECDED TCMs, L1 caches, a triplicated
context transfer queue, an always-on watchdog, an error management unit, an interrupt controller,
AXI4 manager and subordinate ports and a debug module. Target: ASAP7, `clk_core` 400 MHz,
`clk_aon` 100 MHz.

This is release 1.0: the complex as the requirements specify it, with the release corrections
(per-hart fast page, a context-queue push that never holds the control core, an error-record
clear that cannot erase an unread record, an always-on domain independent of the core reset,
an AXI time-out table that escalates instead of stalling, side-effect-free debug reads). Its
measured figures, each with the make target that measured it, are under "Measured results";
what is missing or missed is under "Known issues".

The specification is in `doc/` (reStructuredText): `doc/architecture.rst`, one chapter per unit
in `doc/units/`, `doc/registers.rst`, `doc/integration.rst`, `doc/testplan.rst`,
`doc/formal.rst` and `doc/seu.rst`. The software header and driver are in `sw/`.

## Block diagram

```
                 +------------------------------- idscp_top ---------------------------------+
  straps ------->|  +--------------------+            +-------------------------------+       |
  APB debug ---->|  | debug module       |--halt/step-| compute core (idscp_cmp_core) |       |
                 |  +--+-----------------+  access    | 4 harts, RV32IMAC, 6 stages   |       |
                 |     | system bus                   | front end  | pipeline         |       |
                 |  +--v-----------------+            | I-cache    | LSU + D-cache    |       |
                 |  | control core (TMR) |            +--+-----+---+----+----+---+----+       |
                 |  | RV32EMC, M/U, PMP  |               |     |        |    |   | fast     |
                 |  +--+------+---+---+--+               |     |        |    |   | page     |
                 |     |fetch |data rb rb-priv            |     |        |    |   |          |
                 |  +--v------v------------------------- v ----|--------v--+ |   |          |
                 |  | TCM subsystem: ITCM 64 KB, DTCM 2 x 64 KB, SECDED,     | |   |          |
                 |  | arbiters, firewall, AMO unit, scrubber, injection      | |   |          |
                 |  +------------^-------------------------------------------+ |   |          |
  AXI4 sub 32b ->|  +------------+---+    +-- idscp_periph --------------------+-+---v------+  |
                 |  | AXI subordinate|--->| register bus fabric: shared | private           |  |
                 |  +----------------+    | run controller, context transfer queue (TMR),  |  |
  irq[63:0] ---->|------------------------| interrupt controller + timer, error management |--|-> err
                 |                        | unit + injection, status, watchdog (clk_aon)   |--|-> wdt rst
                 |                        +------------------------------------------------+  |
  AXI4 mgr 64b <-|  +-------------------------------------------------+                       |
                 |  | AXI manager: 7 sources, 8 outstanding, time-outs |<- I/D refills, stores, |
                 |  | with late responses dropped, segment table, poison|  uncached, debug      |
                 |  +-------------------------------------------------+                       |
                 +-----------------------------------------------------------------------------+
```

## Features

Each of these is exercised by the tests named in `doc/testplan.rst`.

- **Control core** (`rtl/ctrl_core`): RV32EMC with Zicsr and Zifencei, machine and user modes,
  4 PMP regions (OFF/TOR/NA4/NAPOT, lock, MPRV), precise exceptions, local interrupts, a
  four-stage interlocked pipeline with a fetch buffer and RVC aligner, JAL and backward branches
  redirected from decode, TCM loads requested from decode, posted full-word TCM stores and posted
  register-bus stores (an erroring posted store raises the store bus-error interrupt), debug halt,
  step and abstract access, retire interface; a presented external fetch request keeps its
  payload until its grant. Every flop is an `idscp_tmr_reg` (three copies with
  keep attributes, majority vote, voted value written back each cycle); disagreements drive an
  error event and the saturating `mvoterr` counter. `make lint` fails on any other flop in the
  folder; `make elab` shows that the three copies of every flop survive Yosys synthesis.
- **Compute core** (`rtl/cmp_frontend`, `rtl/cmp_pipeline`, `rtl/icache`, `rtl/dcache`,
  `rtl/top/idscp_cmp_core.sv`): four harts (two in bringup-min), fetch thread select, gshare with
  per-hart history, BTB tagged by hart, return stack per hart, two-entry fetch buffer per hart,
  RVC aligner; six-stage pipeline F1 F2 D X M W with per-hart scoreboard and forwarding,
  two-stage multiplier, shared radix-4 divider with per-hart ownership and kill on flush, per-hart
  register files with word parity (a parity error stops the hart before commit), parked loads,
  a W-stage response slot for predicted TCM loads, precise traps, WFI, FENCE and FENCE.I; a trap
  clears the hart's LR/SC reservation; a restart cancels the hart's parked access and starts it
  without waiting.
- **Caches**: I-cache 16 KB 2-way with parity (a parity error invalidates, refetches and is
  logged; a tag parity error in another way of the set leaves a clean hit a hit), wrapping
  critical-word-first refills. D-cache 16 KB 2-way write-through with SECDED
  data and parity tags, MSHRs with fill buffers and hit-under-miss across harts, next-line
  prefetcher, 8-entry merging store buffer, a store update pipeline of one acknowledge per cycle,
  poisoned fills never installed (a poisoned load faults on its hart only, if it commits), paths
  to the TCMs (AMO, LR/SC), register bus, fast page (context-queue pops at hit latency, and
  hart-tagged fast-page responses delivered to their hart's parked access) and uncached device
  memory.
- **TCM subsystem** (`rtl/tcm`): ITCM with two SECDED lanes per 64-bit row, two-bank DTCM,
  fixed-priority arbiters with anti-starvation, firewall, AMO unit with one reservation per
  compute hart, init engine, one error event per RAM, error injection, background scrubber with
  collision cancel and a demand write-back queue.
- **Context transfer queue** (`rtl/ctq`, every flop triplicated): broadcast and shared-stream
  transfers, pushes back to back; a push to a full queue is refused at once with an error and the
  sticky STATUS.overflow bit (cleared by CMD bit 2 or an abort), so the control core's private
  register port never waits on the compute harts; per-hart read pointers, hand-over and done
  interrupts, abort in any state; fast-page responder with one waiting-pop slot per compute hart
  and hart-tagged responses (a pop waiting on an empty queue delays no other hart's pop, status
  read or heartbeat; a ready pop passed over for another hart's request is answered in the next
  cycle), status, heartbeat.
- **Error management unit** (`rtl/emu`): record banks by the configuration's source table,
  loss-free intake of 16 event ports, severity overwrite and overflow, a record sequence number
  in B_STATUS[23:16] (a write-one-to-clear acts only with the current number; stale clears are
  ignored and counted in EMU_STALE_CLEARS, so no unread record is cleared), corrected counters
  with threshold interrupts, firmware-first interrupt, uncorrected and fatal outputs, one
  error-injection register per protected array with a 7-bit bit index that reaches every stored
  bit (the I-cache data parity bits 64 and 65 included; the register-file injection's done pulse
  in its write cycle).
- **Interrupt controller and timer** (`rtl/intc`): 64 level or edge sources (16 in bringup-min),
  7 priorities, per-target enables, threshold and race-free claim/complete for all harts, a
  pipelined priority search, 64-bit timer with per-hart compare and software interrupts, latched
  store bus errors; a debug-bus read of T_CLAIM returns the claim value without claiming (the
  register chapter lists every register with a read side effect).
- **Watchdog** (`rtl/wdt`, `clk_aon`): stage-1 and stage-2 limits, monitored mask, heartbeat flags
  that only their hart sets, kick and lock from the control core's private port, per-hart
  time-out interrupts, system reset request held until the always-on side sees the core domain
  in reset; the always-on domain is independent of the core reset (`rst_core_ni` alone keeps the
  count, configuration, lock and status), RESET_CAUSE (stage-2 expiry, missed harts, saturating
  count of watchdog resets); every crossing through the common cells, recovering from a reset of
  either domain alone.
- **Debug module** (`rtl/debug`): APB4 port with the project's register map, per-hart halt,
  resume, step and halt on restart, abstract GPR and CSR access, four triggers per hart, system
  bus access to the TCMs, the register segments and external memory.
- **AXI** (`rtl/axi`): 64-bit manager with 40-bit addresses, IDs {source, hart, epoch, tag}, up to
  8 outstanding transactions, segment table, RUSER poison, SLVERR/DECERR returned and logged, a
  response time-out that frees the slot and drops the late response by ID; a time-out that
  finds the timed-out ID table full raises a fatal bus-error event with the ID, and the XTAB
  register (occupancy, full flag) retires the table on command. 32-bit subordinate
  with INCR, WRAP and FIXED bursts, narrow transfers and strobes, boot release, error events.
- **Register bus** (`rtl/regbus`): registered fabric (ready from flops, one request per cycle per
  block, in order), shared and control-core private segments, status block; **hart run
  controller** (`rtl/runctl`).

## Configurations

| parameter | server-main | bringup-min |
|---|---|---|
| compute harts | 4 | 2 |
| ITCM / DTCM | 64 KB / 128 KB | 4 KB / 4 KB |
| I-cache / D-cache | 16 KB 2-way | 1 KB direct-mapped |
| gshare / BTB | 512 / 32 | 128 / 8 |
| context queue entries | 16 | 4 |
| MSHRs | 6 (deviation from the requirements' four, below) | 2 |
| error record banks | 8 | 2 |
| interrupt sources | 64 | 16 |

`idscp_top` takes one parameter `Cfg` (`idscp_cfg_pkg::CfgServerMain` or `CfgBringupMin`); the
build selects the bring-up value with the define `IDSCP_BRINGUP_MIN`.

Deviation: server-main has six MSHRs where the requirements name four. With four
(`Cfg.mshrs = 4`), `make test TESTS=top_stream` measured 3.78 bytes/cycle (232 stall cycles in a
4,265-cycle window) against the streaming target of 4; with six it measures 4.00. Each entry is
held until two cycles after its line is written, so with four entries one hart's next miss or
prefetch waits for another hart's entry at line boundaries.

## Build and test

```
make lint test elab formal mutants coverage
```

- `make lint`: Verilator `-Wall` and slang on every top of `lint/tops.txt` in both
  configurations (waivers in `lint/verilator.vlt`, each with its reason), Verible format check,
  structure checks.
- `make test`: every test in `dv/unit/` (unit and top-level), fixed seeds, random initial state,
  assertions on. The top-level tests share one bench (`dv/top/tb_top_tests.sv`), built once per
  configuration; every test writes its line, branch and covergroup data to
  `build/unit/<test>/coverage.dat`. `make test TESTS="top_ipc cc"` runs a selection (a name
  selects that test or, where no test has that name, every test named `<name>_*`). The D-cache
  tests share the bench `dv/dc` (built once per configuration, the test kind from `+test=`).
  Results in `build/results.txt`, last line `N passed, M failed`. A test whose folder holds a
  file `known_issue` (naming a line of "Known issues") is recorded as KNOWN when it fails and is
  counted apart; the summary prints that count on the line before the last.
- `make elab`: Yosys (`read_slang`) of every top in both configurations; fails on a latch, a
  combinational loop, an undriven or a multiply driven net; plus the triplication check.
- `make formal`: SymbiYosys proofs (k-induction and pdr) of the arbiters, the FIFO, the TCM port
  merge and the AXI manager's table of timed-out IDs (`doc/formal.rst`).
- `make mutants`: the mutation check (`dv/mutants`, `doc/testplan.rst` "Mutation check"): 30
  deliberate one-line faults of the RTL in `dv/mutants/mutants.tsv`, each applied to a copy of
  the tree and run against the test that kills it; two proved equivalent with eqy, at most two
  waived.
- `make coverage`: line and branch coverage of `rtl/` and the test plan's covergroup and
  cover-property bins, merged from the `coverage.dat` of the last `make test` (every test build
  is instrumented with `--coverage-line --coverage-user`; `dv/` is not instrumented); report in
  `build/coverage/report.txt`, exclusions with reasons in `lint/coverage_exclusions.txt` (RTL
  line and branch points, and cover-point bins that no shipped configuration can reach).
- `make seu`: the full single-event-upset campaign (`doc/seu.rst`; outside CI, hours); its small
  sample is the test `top_seu`.
- `make synth [SYNTH_TOP=<top>]`: OpenROAD-flow-scripts synthesis and timing (outside CI), with
  the one constraint file `syn/idscp.sdc` of every top.
- `make pnr [PNR_TOPS="<top> ..."]`: the stock OpenROAD flow (`syn/config.mk`, `syn/idscp.sdc`)
  of the bring-up configuration through routing and extraction, then `syn/pnr_check.tcl` on each
  routed design: every net routed, no router DRC violation, no negative setup or hold slack
  (recovery and removal included) at the slow (WC) and fast (BC) corners; fails on any miss or a
  missing report (outside CI). bringup-min is 250,836 cells after synthesis, over 40,000, so it is
  laid out unit by unit: control core, compute core, TCM subsystem, periphery, AXI manager and
  subordinate.
- `make gls`: the gate-level checks of the synthesized bring-up netlist in Icarus (`dv/gls`,
  outside CI).
- `bash .ci/run` installs the packages (Debian: `gcc-riscv64-unknown-elf`,
  `picolibc-riscv64-unknown-elf`, `device-tree-compiler`; PyPI: `spike`, the Python distribution
  that ships the Spike ISA simulator binary, into `build/venv`) and runs `make test elab lint`
  (timed alone: the per-landing check), then `make formal mutants` (the mutation check's baseline
  reads the results of the first make), then `make coverage`, and prints the time of each part.

Tools: Verilator 5.052, slang 11, Verible, Yosys 0.69 with `read_slang`, SymbiYosys, the RISC-V
GNU toolchain and picolibc from Debian, Spike from PyPI.

## Measured results

Figures from the tests of this revision (seed 1); each names the command that measured it.
The customer's targets are at server-main.

| Figure | Target | Measured | Command |
|---|---|---|---|
| One compute hart alone, CRC32 loop from cache, IPC | >= 0.55 | 0.713 | `make test TESTS=top_ipc` |
| Four harts, independent CRC32 loops from cache, aggregate IPC | >= 0.85 | 1.000 | `make test TESTS=top_ipc4` |
| Same loops with table and buffer in the DTCM, 1 hart / 4 harts | - | 0.513 / 0.833 | `make test TESTS="top_ipc top_ipc4"` |
| 32-word context broadcast to 4 harts, configuration write to the last restart-PC fetch | <= 200 cycles | 187 cycles | `make test TESTS=top_ctq` |
| Uncorrectable TCM word: RAM read to record valid / to control-core mip (ITCM, DTCM bank 0, bank 1) | <= 6 cycles | 4 / 5 cycles each | `make test TESTS=top_emu` |
| Streaming loads at 20-cycle AXI latency, 4 harts, straight-line loads, steady-state window | >= 4 bytes/cycle | 4.00 (no stall cycle in a 4,076-cycle window) | `make test TESTS=top_stream` |
| Same, 1 hart / unrolled loop 4 harts / unrolled loop 1 hart | - | 3.05 / 3.75 / 2.41 | `make test TESTS=top_stream` |
| D-cache store updates per cycle, back-to-back acknowledges | - | 1.00 | `make test TESTS=dc_stupd` |
| Control-core cycles: ALU / TCM load / TCM word store / register store / taken forward branch / JAL / JALR / mul, div | - | 1 / 1.5 (4 with a dependent use) / 1 / 1 / 6 / 5 / 6 / 35 | `make test TESTS=cc_directed` |
| Interrupt controller: input to meip / claim to next claim | - | 5 / 3 cycles | `make test TESTS=intc` |
| Interrupt controller at the top level: T_THRESHOLD write to meip / claim to its response | - | 3 / 3 cycles | `make test TESTS=top_intc_thresh` |
| EMU corrected event to threshold interrupt (`irq_o`) / to control-core mip | - | 4 / 5 cycles | `make test TESTS=top_emu_thresh` |
| Bring-up: 32-word context broadcast to 2 harts, configuration write to the last restart-PC fetch | - | 124 cycles | `make test TESTS=top_ctq` |
| Control-core flops after Yosys synthesis: three copies of every bit | all | 7551 flops = 3 x 2517 bits, no other flop | `make elab` |
| Formal proofs | all proved | 36 of 36 | `make formal` |
| Mutation check: 30 deliberate faults | killed, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Line / branch coverage of `rtl/` (Verilator statement blocks and if/case/?: arms, all tests merged) | >= 90 % | 99.6 % (1,578 of 1,584) / 98.8 % (1,842 of 1,864) | `make coverage` |
| Test-plan cover points (covergroup and cover-property bins) | - | 81.4 % (245 of 301) | `make coverage` |
| SEU sample: control-core upsets changing a result / array upsets not logged | 0 | 0 of 5 / 0 of 1 read (9 not read) | `make test TESTS=top_seu` |

Synthesis and timing before placement (ASAP7, slow corner, ideal clocks, no wire parasitics,
`clk_core` 2500 ps, `clk_aon` 10000 ps; units with inputs and outputs constrained at 30 % of the
period):

| Top (server-main) | Cells | Worst slack, ps | Worst register-to-register slack, ps | Command |
|---|---|---|---|---|
| `idscp_top` (the complex, 68 SRAM macros) | 430,897 | 36.63 | 36.63 | `make synth` |
| `idscp_emu_top` | 20,189 | 785.17 | 1,413.34 | `make synth SYNTH_TOP=idscp_emu_top` |
| `idscp_ctq_top` | 15,511 | 718.09 | 1,403.81 | `make synth SYNTH_TOP=idscp_ctq_top` |
| `idscp_intc_top` | 21,114 | 1,027.71 | 1,532.02 | `make synth SYNTH_TOP=idscp_intc_top` |
| `idscp_wdt_top` | 1,307 | 1,448.03 | 2,160.37 | `make synth SYNTH_TOP=idscp_wdt_top` |
| `idscp_dm_top` | 12,356 | 833.11 | 1,953.09 | `make synth SYNTH_TOP=idscp_dm_top` |
| `idscp_rb_fabric` | 19,425 | 1,276.09 | 1,718.34 | `make synth SYNTH_TOP=idscp_rb_fabric` |

The complex row is of this revision's RTL. Of the unit rows, the interrupt controller's was
measured before its control-core bus-error bit was added, the debug module's before its last
trigger and system-bus change, and the interrupt controller's and the watchdog's before their
declarations were split one per line (no logic change). Recovery and removal of the asynchronous
resets are not in these figures (reset nets are not buffered before placement); the first flops
of the synchronizers, fed from the other clock group, are listed as crossings and not timed.
Placement, routing, hold and the fast corner are not run (`make pnr` does not exist yet). The
report (`build/syn/<top>/report.txt`) groups failing endpoints by the units their worst paths
run between.

## Known issues

One list: features not yet built, targets missed, tests that are missing, and weaknesses found
by review or by the tests. Each line gives its reason.

- Weakness: the streaming target is met without margin (`make test TESTS=top_stream`: 4.00
  bytes/cycle needs a load retired in every cycle of the window). It relies on the D-cache's
  fill requests being paced four cycles apart (the test's AXI memory lets a new burst interrupt
  an older one, which delays the older line's later beats) and on at most four fills in flight
  (the memory port's two-bit tag; each hart needs a line every 32 cycles, a fill holds its tag
  about 28). Other read traffic (I-cache refills, uncached loads) is not in the measurement.
- Timing margin: the complex meets 2500 ps before placement by 36.63 ps (`make synth`); the
  worst paths run from the compute pipeline's W-stage valid flop through the execute stage into
  the D-cache array's M-stage line register (the enable of a pipeline register): wire delays
  after placement may take more than that margin. The earlier failure (-354.37 ps from the AXI
  subordinate through the TCM arbiter into the control core's stall logic) was removed by giving
  the control core a TCM grant from its own request and flops (one arbiter cell,
  `idscp_starve_arb`).
- Not built: `make pnr` (placement and routing of the bring-up configuration, hold and the fast
  corner, the gate-level start from X in Icarus).
- Coverage: Verilator's line coverage has one point per statement block of procedural code (an
  always body, an if or case arm); continuous assignments and expressions have no point and
  toggle coverage is not measured, so 99.6 % says little about the logic of `assign`
  statements. Cover points: the multi-hart interleaving covergroup reaches 24 of its 63 bins;
  the points not hit are listed in `build/coverage/uncovered.txt` and `uncovered_bins.txt`.
- Mutation check: two faults are waived (`dv/mutants/mutants.tsv`): the D-cache victim mark of
  a fill whose valid bit is not yet written (one extra refill, no wrong data; no test checks
  refill counts of two fills of one set) and the I-cache hit way of a matching tag with a tag
  parity error (the I-cache chapter does not say whether that data is checked).
- SEU campaign: the full `make seu` (about 2,460 injections, hours on 8 cores) was not run; a
  reduced campaign of 205 injections (5 bits per group) found no failure, so every P_FAIL is 0
  with a 95 % interval of 0 to 0.52; most array upsets were never read before the end.
- Fast page: a pop waiting on the fast-page bus holds the responder, so other harts' fast-page
  accesses (status reads, heartbeat writes) wait behind it (the bus response carries no hart).
  Broadcast pops take the hit path; a shared-stream transfer serializes its pops.
- Context queue: a push held on a full queue holds the control core's private register port, so
  an abort cannot pass it; firmware reads STATUS.level before pushing far ahead.
- Error management unit: an event of higher severity arriving between the firmware's read of a
  record and its write-one-to-clear is lost from the record (overflow is set when a record is
  overwritten).
- Interrupt controller: meip lags a claim by up to two cycles (a claim in that window returns 0);
  a read of T_CLAIM by any master claims, the debug bus included.
- Watchdog: the two domain resets must be asserted together; a reset of one domain alone may
  leave a crossing half done (not supported, not tested).
- AXI manager: with all eight entries of the timed-out ID table and all slots held by
  subordinates that never answer, the manager stalls until reset.
- Error injection: the 6-bit bit index cannot reach the I-cache data parity bits 64 and 65; the
  register-file injection's done pulse comes one cycle after its write.
- Control core: a TCM load costs two cycles before a dependent use (one load-use stall was the
  aim and is not built): the TCM answers two cycles after its grant (RAM read, then SECDED
  correction) and the operand network sits in decode, so one stall needs the response bypassed
  into the execute stage's ALU and branch compare in its arrival cycle (response multiplexer,
  alignment, bypass, 32-bit add, redirect in one cycle): judged too long for 2500 ps by
  estimate, not built or synthesized; the early TCM read of a load is not gated by PMP (a denied read is performed and
  discarded); a backward branch that falls through pays 5 cycles; `idscp_cc_wb.sv` and
  `idscp_cc_fetch.sv` are near or over the 600-line guideline.
- `idscp_dc_top.sv` is about 1,000 lines (mostly wiring), over the 600-line guideline.
- Test code: the bench top of `dv/unit/mut_cc` repeats that of `dv/unit/cc` (68 lines) instead
  of sharing it; the SEU bench's file list (`dv/seu/tb.f`) repeats `dv/top/tb.f` by hand.
- Register-bus fabric: a requester switching blocks waits for its earlier responses; the
  request-to-response latency is four cycles.
- Tests: the top-level EMU test runs in server-main only; the EMU same-cycle clear at the top
  level is not tested, the threshold test uses bank 0 only and one event at a time; the
  cache-injection records are checked to the line address; the interrupt-controller threshold
  test uses edge sources and one compute target; in the LR/SC test every write from another
  core is ordered before the SC by the program (the race of a write against an SC is not
  tested).
- Debug: halting the control core again within 35 cycles of every resume keeps restarting a
  multiply or divide in flight.
- Untested: D-cache disabled (`dc_enable_i` = 0), changes of the segment table or the firewall
  window under traffic.
- CI time: `bash .ci/run` took 28 minutes 36 seconds on 8 cores (shared with other builds) on this revision (lint, test,
  elab, formal and mutants in one parallel make, then coverage), against the half-hour aim for
  the full set; the critical path is the fault-injection bench build followed by the five-minute
  `top_seu` run. The time of lint, test and elab alone against their ten-minute aim was not
  measured on its own (the mutation runs share the cores with the tests).
