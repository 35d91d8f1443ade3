# Idaho-SCP

Idaho-SCP is a heterogeneous RISC-V system control core complex for the management island of a
server SoC: a fully triplicated RV32EMC control core (hart 0) supervises a fine-grained
multithreaded RV32IMAC compute core (harts 1..N; with Zba, Zbb, Zbc and Zbs in server-main),
with SECDED TCMs, L1 caches, a triplicated context transfer queue, an always-on watchdog, an
error management unit, an interrupt controller, AXI4 manager and subordinate ports and a debug
module. Target: ASAP7, `clk_core` 400 MHz,
`clk_aon` 100 MHz.

This is release 1.0: the complex as the requirements specify it, with the release corrections
(per-hart fast page, a context-queue push that never holds the control core, an error-record
clear that cannot erase an unread record, an always-on domain independent of the core reset,
an AXI time-out table that escalates instead of stalling, side-effect-free debug reads), and
the next release's features, each a field of the configuration, on in server-main and off in
bringup-min: Zba, Zbb, Zbc and Zbs on the compute harts, AXI exclusives for LR.W, SC.W and AMOs,
the instruction trace encoder, hardware performance monitors on every hart, the hardware
checkpoint and rollback of the compute harts (recovery unit), the write-back D-cache, the memory
built-in self-test with the TCM row remap, the architectural clock gating and the
redundant-thread mode of hart pairs; packed SIMD is not built. The layout (bring-up, part by
part) and the gate-level run are of this revision's bring-up RTL (two layout parts laid out
at an earlier revision with the same RTL files; layout table). Its measured
figures,
each with the make target that measured it, are under "Measured results"; what is missing or
missed is under "Known issues".

The specification is in `doc/` (reStructuredText): `doc/architecture.rst`, one chapter per unit
in `doc/units/`, `doc/registers.rst`, `doc/integration.rst`, `doc/testplan.rst`,
`doc/formal.rst` and `doc/seu.rst`; the trace unit's chapter is `doc/units/trace.rst`. The software header and driver are in `sw/`.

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
                 |  | AXI manager: 8 sources, 8 outstanding, time-outs |<- I/D refills, stores, |
                 |  | with late responses dropped, segment table, poison|  uncached, dbg, trace |
                 |  +-------------------------------------------------+                       |
                 +-----------------------------------------------------------------------------+
```

## Features

Each of these is exercised by the tests named in `doc/testplan.rst`.

- **Control core** (`rtl/ctrl_core`): RV32EMC with Zicsr and Zifencei, machine and user modes,
  4 PMP regions (OFF/TOR/NA4/NAPOT, lock, MPRV), precise exceptions, local interrupts, a
  four-stage interlocked pipeline with a decoupled fetch (an instruction queue filled under a
  credit count, an RVC aligner and a two-entry instruction buffer; JAL and backward branches
  predecoded into the buffer and redirected by fetch's own adder, predicted taken; forward
  branches predicted not taken and corrected in execute; every execute or writeback redirect
  registered once before the fetch PC), TCM fetch words and loads used from the raw RAM word
  with a replay when its syndrome is non-zero, a radix-16 multiplier (MUL 10 cycles, DIV 34),
  TCM loads requested from decode (not behind a WFI, FENCE or FENCE.I in execute or writeback),
  posted full-word TCM stores and posted
  register-bus stores (an erroring posted store raises the store bus-error interrupt), debug halt
  (a halt request lets a multiply or divide that has started finish and halts after it), step
  and abstract access (the access request registered at the core's port, done two cycles after
  it), load/store triggers matched in execute, retire interface; a presented external fetch request keeps its
  payload until its grant. Every flop is an `idscp_tmr_reg` (three copies with
  keep attributes, majority vote, voted value written back each cycle); disagreements drive an
  error event and the saturating `mvoterr` counter. `make lint` fails on any other flop in the
  folder; `make elab` shows that the three copies of every flop survive Yosys synthesis.
- **Compute core** (`rtl/cmp_frontend`, `rtl/cmp_pipeline`, `rtl/icache`, `rtl/dcache`,
  `rtl/top/idscp_cmp_core.sv`, the fetch unit `rtl/top/idscp_cmp_fetch.sv` holding the front end
  and the I-cache): four harts (two in bringup-min), fetch thread select, gshare with
  per-hart history, BTB tagged by hart, return stack per hart, two-entry fetch buffer per hart
  with a residue register for a 32-bit instruction that straddles two fetch blocks, RVC aligner,
  no fetch past an instruction after which only a redirect continues (MRET, ECALL, FENCE.I), a
  registered turn per fetch port (ITCM request, I-cache lookup) given round-robin to a hart that
  waits for the port, so that a port free only in single cycles is shared; six-stage pipeline F1 F2 D X M W with per-hart scoreboard and forwarding,
  two-stage multiplier, shared radix-4 divider with per-hart ownership and kill on flush, per-hart
  register files with word parity (a parity error stops the hart before commit), parked loads,
  a W-stage response slot for predicted TCM loads, precise traps, WFI, FENCE and FENCE.I; a trap
  clears the hart's LR/SC reservation; a restart cancels the hart's parked access and starts it
  without waiting; mtval of an instruction access fault is the faulting halfword's address (PC
  + 2 when only the second half of a 32-bit instruction faults); a hart halted by the debugger
  before its first start reads restart_pc as dpc and starts there. Bit manipulation in
  server-main (`zb_ext`; bringup-min has none of its logic and traps its encodings as illegal):
  Zba, Zbb, Zbc (clmul, clmulh, clmulr) and Zbs, RV32, misa `0x4000_1107` (bit B); every
  instruction but the carry-less multiplies single-cycle in X with the ALU's forwarding
  (shNadd through the ALU adder with a shifted operand), the carry-less multiplies on the
  multiplier's two stages with MUL's latency; compute programs for server-main may use them
  (`-march=rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs`, Spike
  `--isa=rv32imac_zicsr_zifencei_zba_zbb_zbc_zbs`).
- **Caches**: I-cache 16 KB 2-way with parity (a parity error invalidates, refetches and is
  logged; a tag parity error in another way of the set leaves a clean hit a hit), wrapping
  critical-word-first refills, a check walk (IC_CTRL[2]) that reads every valid line through the
  parity checks and logs what it finds. D-cache 16 KB 2-way write-through with SECDED
  data and parity tags, four MSHRs (two in bringup-min) with fill buffers, each free at its
  line's last beat (28 cycles at 20 cycles of AXI latency), a line-write register that writes the
  line into the array and serves hits meanwhile, fill requests in the cycle after allocation and
  interleaved fill beats taken at one per cycle, hit-under-miss across harts, next-line
  prefetcher, 8-entry merging store buffer, a store update pipeline of one acknowledge per cycle,
  poisoned fills never installed (a poisoned load faults on its hart only, if it commits), paths
  to the TCMs (AMO, LR/SC), register bus, fast page (context-queue pops at hit latency, and
  hart-tagged fast-page responses delivered to their hart's parked access) and uncached device
  memory; a hart's access waits only for a pending access of its own port that it could take the
  response of (in order on the TCM, register-bus and fast-page ports, the same epoch on the
  uncached port), so a restarted hart never waits for its old epoch's uncached load.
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
  loss-free intake of 21 event ports, severity overwrite and overflow, a record sequence number
  in B_STATUS[23:16] (a write-one-to-clear acts only with the current number; stale clears are
  ignored and counted in EMU_STALE_CLEARS, so no unread record is cleared), corrected counters
  with threshold interrupts, firmware-first interrupt, uncorrected and fatal outputs, one
  error-injection register per protected array (K = 7 + N, plus 3N with the recovery unit's
  logs, checkpoint files and checkpoint CSR words: 23 in server-main, 9 in bringup-min) with a
  7-bit bit index that
  reaches every stored bit (the I-cache data parity bits 64 and 65 included; the register-file
  injection's done pulse from a flop, in the cycle after the flipped write). A compute store,
  AMO or SC that faults on the firewall (ITCM or the private DTCM window) is logged as a
  firewall event when its trap is taken.
- **Interrupt controller and timer** (`rtl/intc`): 64 level or edge sources (16 in bringup-min),
  each input taken as the majority of its last three synchronized samples (an edge source is
  held for at least three `clk_core` cycles, and as long low between two pulses),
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
  either domain alone; the held word of every handshake cell is a triplicated register without
  reset, loaded at acceptance, so a word is executed whole or not at all in every reset order.
- **Debug module** (`rtl/debug`): APB4 port with the project's register map, per-hart halt,
  resume, step and halt on restart, abstract GPR and CSR access, four triggers per hart, system
  bus access to the TCMs, the register segments and external memory; PREADY from flops, low
  until the first edge after the reset release (a transfer started earlier waits).
- **Instruction trace** (`rtl/trace`, `Cfg.trace`: server-main only): one E-Trace branch-trace
  encoder per hart (the control core and every compute hart) on the retire interfaces, with
  the packets of the *Efficient Trace for RISC-V* specification (formats 1, 2 and 3: start,
  trap, support), delta or full addresses, sign-based compression and a periodic
  resynchronisation; hart, privilege and address-range filters; a funnel that merges the
  packets into frames of 64-bit words with hart IDs and optional `mtime` timestamps; an 8 KB
  trace RAM with wrap and stop modes, read through the debug port's trace window, or a
  system-memory buffer written through the AXI manager's trace source. A hart is never held: a
  packet that finds its hart's four-entry FIFO full is dropped, counted and marked by a
  trace-lost support packet and a resynchronisation. Tracing starts and stops by register or
  by the debug triggers' trace actions (a per-hart trace window).
- **Performance monitors** (`Cfg.zihpm`: server-main only; `rtl/cmp_pipeline/idscp_cp_hpm.sv`,
  `rtl/ctrl_core/idscp_cc_hpm.sv`): on every hart, the control core included (its counters
  triplicated), mcycle, minstret and eight 64-bit mhpmcounters with mhpmevent and mcountinhibit
  (Zicntr, Zihpm); twelve events (I-cache and D-cache accesses and misses, MSHR-full and
  store-buffer-full stalls, branch mispredicts, fetch-buffer empty cycles, issue cycles lost to a
  hazard, TCM arbitration losses, fast-page waits, corrected errors), registered at the units
  that detect them and counted in full when several fall in one cycle; a counter-overflow bit
  per counter and the local counter-overflow interrupt (mip/mie bit 13, Sscofpmf style); each
  compute hart's counters read and written by the control core through its window of the
  compute-core register block, so that firmware profiles a hart without stopping it.
- **AXI** (`rtl/axi`): 64-bit manager with 40-bit addresses, IDs {source, hart, epoch, tag}, up to
  8 outstanding transactions, segment table, RUSER poison, SLVERR/DECERR returned and logged, a
  response time-out that frees the slot and drops the late response by ID; a time-out that
  finds the timed-out ID table full raises a fatal bus-error event with the ID, and the XTAB
  register (occupancy, full flag) retires the table on command; AXI exclusive accesses (AxLOCK,
  EXOKAY) of the compute uncached port. 32-bit subordinate
  with INCR, WRAP and FIXED bursts, narrow transfers and strobes, boot release, error events;
  AWREADY, WREADY and ARREADY low until the first edge after the reset release, so a transfer
  presented from the first edge after `rst_core_ni` rises waits and is answered.
- **AXI exclusives** (`Cfg.axi_exclusive`, server-main; `rtl/dcache`, `rtl/axi`): LR.W, SC.W and
  AMOs of the compute harts to a segment marked exclusive-capable (SEG[i] bit 19) become AXI
  exclusive read and write pairs with the hart's ID on the uncached port (AxCACHE never cacheable or
  bufferable), issued only when non-speculative and after the hart's stores are acknowledged; the
  cached copy of the line is invalidated (stale marking of fills in flight, way cleared through the
  store update pipeline) before each exclusive read and after each successful exclusive write; a
  local reservation per hart (cleared by a trap, a restart, every SC of the hart, whatever its
  target), an SC without it fails without a bus access; AMOs retry a lost exclusive write up to 16
  attempts; OKAY to an exclusive read, or an AMO never granted, faults with an EMU record (AXI
  source, causes 6 and 7); SLVERR and DECERR fault and are logged as bus errors. Without the field
  the logic is absent and those accesses fault as before.
- **Recovery unit** (`rtl/recovery`, `Cfg.recovery`, server-main; chapter
  `doc/units/recovery.rst`): per compute hart a SECDED checkpoint file (x1..x31 and the PC),
  seven SECDED words in flops holding the writable CSRs (mstatus MIE/MPIE, mie, mtvec, mepc,
  mcause, mtval, mscratch; copied after the first commit point that follows a change, written
  back by every rollback), a 32-entry SECDED log of the register writes since the checkpoint
  and 16 held stores that no other hart and no bus sees (the hart's own overlapping loads wait
  for their release); background commit at a programmable retire interval, a nearly full
  buffer, every park and completion (so before every uncached, device, register, fast-page and
  atomic access and FENCE), trap, MRET, WFI, CSR write, quiesce, debug halt, start and resume:
  one log entry a cycle into the checkpoint file, held stores released to the store buffer in
  program order;
  rollback on a register-file parity error (instead of the stop), the watchdog's stage-1
  time-out (RCV_WDT_ENABLE), the run controller's ROLLBACK command (RC_ROLLBACK, triplicated) and
  a redundant-thread mismatch: kill, discard, restore one register a cycle
  and resume at the checkpoint PC (about 40 cycles); a rollback record on the retire interface
  (`rollback`, `tval` = records undone) and a corrected EMU event (ERR_SRC_RCV); a second
  rollback to one checkpoint or a double-bit error escalates (uncorrected record, hart stopped
  until a restart). Registers in the compute-core block's recovery window (enable per hart,
  interval, watchdog enable, checkpoint PC and status per hart). Performance counters are not
  part of the checkpoint. **Redundant-thread mode** (`Cfg.rtm`, server-main; recovery chapter,
  section Redundant-thread mode): harts (1, 2) and (3, 4) pair as leading and trailing hart
  (RTM_CTRL, set while both are stopped); the trailing hart performs no data access and takes
  the leading hart's load values, atomic and SC results, faults, non-deterministic CSR reads
  (mhartid, mip, counters) and interrupt points from a 16-entry load value queue, and its stores
  are compared with the leading hart's held stores (8-entry store compare queue, address, bytes
  and data); each hart's register writes enter a 32-bit signature, and the trailing hart
  declares a commit point only where the pair has compared the two signatures (after each
  load value queue entry, among them a mark at every trap, MRET and CSR write and after at
  most RCV_INTERVAL records, and when caught up), so the pair's checkpoint takes only register
  values that agree; the leading hart's held stores are released once, at those commit points;
  a mismatch (six kinds, ERR_SRC_RTM event, RTM_STATUS) rolls both harts back to the
  trailing hart's checkpoint (the leading hart takes its registers and CSRs), the slack is
  bounded by the queues and a lag of 128 records.
- **Memory self-test** (`Cfg.mbist`, server-main; `rtl/common/idscp_mbist_ctrl.sv` and one
  `idscp_mbist_collar` per RAM array; chapter `doc/units/mbist.rst`): March C- and a
  checkerboard on the raw codewords (ECC and parity bits tested as data) of the TCMs, the cache
  tag and data arrays, the checkpoint files and recovery logs and the trace RAM, all tested
  arrays in parallel at one access a cycle (245,769 cycles for both algorithms in server-main);
  started by the strap `mbist_strap_i` at reset (the control core and the TCM ports wait) or from
  the APB debug port while the control core is held by the boot hold (refused otherwise); per
  array pass or fail, first failing address, bit and element, in the debug window 0x400 and the
  read-only private block at 0x0021_8000. The tested arrays are fenced (TCM grants stop and the
  init engine runs again afterwards; caches refuse lookups and are invalidated). TCM row remap:
  one spare row of flops per TCM RAM (REMAP registers of the TCM configuration block), under the
  RAM's SECDED, init, scrubber and injection. The compute register files, the predictor and the
  BTB are flop arrays left to scan test.
- **Architectural clock gating** (`Cfg.clock_gating`, server-main; architecture chapter, section
  Clock gating, and the unit chapters): the common clock-gate cell `idscp_clock_gate` clocks
  each compute hart's register file (open in the cycles with a write source of the hart: W,
  walk, restore, abstract access), its fetch-buffer and return-stack entries (open in reset and
  while the hart may fetch or has a fetch or return-stack update in flight), the divider's
  datapath (a divide in X or in progress), each MSHR's fill buffer (while it receives a line) and
  the debug module's hart and system-bus blocks (in reset, APB access cycles, halt on restart,
  abstract and system-bus accesses in flight); the gates open in reset are those in front of
  flops with an asynchronous reset, so that these take it at a clock edge too. Every enable comes
  from flops and is a superset of the writes it gates, so no latency changes (zero cycles of
  wake-up); each gated module asserts that its flops' next state equals their present state
  while its gate is closed. `test_en_i` forces every gate open. The triplicated units are never
  gated. Without the field no gate and no enable logic exists.
- **Write-back D-cache** (`Cfg.wb_dcache`, server-main; `rtl/dcache`, `rtl/axi`): a segment
  marked cacheable and write-back (SEG[i] bit 20) keeps compute stores in the D-cache (dirty bit
  per line; the tag word with the dirty bit under SECDED); a store miss allocates the line and
  merges into it, or, without a free MSHR or to the line of an AXI exclusive sequence in progress
  (not cached until it ends), is written through as a partial line write; a
  two-entry eviction buffer writes dirty victims back as 4-beat INCR bursts on the fill port
  (WUSER poison on a beat with an uncorrectable word, logged as uncorrected), without blocking
  the read miss that evicted them, and a later miss to a line it holds waits for the write-back;
  Zicbom `cbo.clean`, `cbo.flush`, `cbo.inval` on the compute harts; clean-all and flush-all
  commands with a busy bit (STATUS DC_CTRL[3], [4], [8]); FENCE and FENCE.I wait for the
  write-backs; a background scrubber (STATUS DC_SCRUB) corrects words and tag words in place and
  writes back or drops lines with uncorrectable words. Other masters (control core, debug system
  bus, I-cache) see memory only. With checkpointing, stores of write-back segments are held and
  released like any other and then update the cache only (a line holds only committed stores);
  the cache-block operations park like FENCE, so each is a commit point and ends its interval.
- **Register bus** (`rtl/regbus`): registered fabric (ready from flops, one request per cycle per
  block, in order), shared and control-core private segments (the private segment in its own
  module `idscp_rb_priv` with its queues `idscp_rb_queue`), status block; **hart run
  controller** (`rtl/runctl`).
- **Supervision units triplicated**: every flop of the watchdog (both clock domains), the run
  controller, the EMU with its injection block, the interrupt controller with its timer, the
  register bus's private segment and the status block is an `idscp_tmr_reg`, as in the control
  core and the context queue; next-state logic is single. The synchronizer stages of the
  crossings stay single, and the destination takes the majority of its last three samples (the
  synchronizer output and two triplicated sample registers), so one flipped stage changes
  nothing. Each unit's disagreements give one corrected voter event per cycle with its own EMU
  source (12 watchdog, 13 run controller, 14 EMU, 15 interrupt controller, 16 register bus; the
  EMU's own event re-enters its intake); an always-on disagreement is held in a triplicated
  sticky flag and crosses to `clk_core` as one event. `make lint` fails on any other flop in
  these folders and files (`TMR_ONLY` in the Makefile), and `make elab` shows that the three
  copies of every flop survive synthesis and lists the synchronizer flops by instance. The
  register bus's shared segment is not triplicated (known issues).

## Configurations

| parameter | server-main | bringup-min |
|---|---|---|
| compute harts | 4 | 2 |
| ITCM / DTCM | 64 KB / 128 KB | 4 KB / 4 KB |
| I-cache / D-cache | 16 KB 2-way | 1 KB direct-mapped |
| gshare / BTB | 512 / 32 | 128 / 8 |
| context queue entries | 16 | 4 |
| MSHRs | 4 | 2 |
| error record banks | 8 | 2 |
| interrupt sources | 64 | 16 |
| Zba, Zbb, Zbc, Zbs on the compute harts | on | off |
| AXI exclusives | on | off |
| instruction trace | on, 8 KB trace RAM | off |
| performance monitors (Zihpm) | on | off |
| checkpoint and rollback of the compute harts | on, 32-entry log, 16 held stores per hart | off |
| memory self-test and TCM row remap | on | off |
| architectural clock gating | on | off |
| write-back D-cache (write-back segments, SECDED tags, Zicbom) | on | off |
| redundant-thread mode of hart pairs (16-entry load value queue, 8-entry store compare queue per pair) | on | off |

`idscp_top` takes one parameter `Cfg` (`idscp_cfg_pkg::CfgServerMain` or `CfgBringupMin`); the
build selects the bring-up value with the define `IDSCP_BRINGUP_MIN`.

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
  file `known_issue` (first line: a line of "Known issues"; a line `check: <name>`: the failing
  check it shows) is recorded as KNOWN, and counted apart, only when that check is its only
  failure at its final verdict; a time-out, a crash, an assertion, another check or a missing
  verdict is a FAIL, and `top_seu_ctrl` never takes a mark. The summary prints the KNOWN count on
  the line before the last. Each run has a wall-clock limit, `TEST_TIMEOUT` (1,200 s; the
  longest runs are near 600 s: `top_rand_cmp` about 580 s of one core, `top_stream` reached
  600 s in a CI run), or the larger
  number of seconds in the test folder's file `run_limit` (with its reason; no test has one).
- `make elab`: Yosys (`read_slang`) of every top in both configurations; fails on a latch, a
  combinational loop, an undriven or a multiply driven net; plus the triplication check.
- `make formal`: SymbiYosys proofs (k-induction and pdr) of the arbiters, the FIFO, the TCM port
  merge, the AXI manager's table of timed-out IDs and the unreachability of the AXI manager
  arbiter's starved grant in the complex's use (`doc/formal.rst`).
- `make mutants`: the mutation check (`dv/mutants`, `doc/testplan.rst` "Mutation check"): 36
  deliberate one-line faults of the RTL in `dv/mutants/mutants.tsv` (30 drawn at random, two of
  them drawn again when their lines went with the triplication of their units, one on the
  voter OR of each triplicated supervision unit, and one on the instruction bit of the control
  core's external data requests), each applied to a copy of the tree and run
  against the test that kills it; an entry may instead be proved equivalent with eqy; at most two
  waived.
- `make coverage`: line and branch coverage of `rtl/` and the test plan's covergroup and
  cover-property bins, merged from the `coverage.dat` of the last `make test` (every test build
  is instrumented with `--coverage-line --coverage-user`; `dv/` is not instrumented); report in
  `build/coverage/report.txt`, exclusions with reasons in `lint/coverage_exclusions.txt` (RTL
  line and branch points, and cover-point bins that no shipped configuration can reach). A cover
  property counts once per source position (module and name), hit when any instance hits it.
  The target fails on a line or branch figure under 90 %, on a cover-point bin neither hit nor
  excluded, on an excluded point or bin that a test hits, and on a missing or unreadable
  coverage file.
- `make seu`: the single-event-upset campaign (`doc/seu.rst`; outside CI, about 7.6 CPU-hours,
  4.6 hours at `SEU_JOBS=2`, estimated from `make seu SEU_BITS=5 SEU_ARRAY_WORDS=5`): each
  injection's run booted through a back-door TCM load, ended by the sweep of the protected arrays
  (the TCM part a scrubber pass), by default a copy of one golden run per batch made at the
  upset's cycle (`SEU_METHOD=fork`; `fresh`: a simulation from the reset per injection) and
  stopped once its state hash equals the golden run's at a checkpoint (`SEU_EARLY_STOP=1`);
  results kept per injection with the revision in `build/seu/campaign/run` (a new `make seu`
  continues where the last stopped), report `build/seu/report.txt`. Its groups:
  the control core, the compute core, the context queue, the supervision units (`sup`: every
  copy of every triplicated flop and the synchronizer stages of the watchdog, the run
  controller, the EMU, the interrupt controller, the private segment and the status block; pass:
  no upset changes a result, loses or invents a record, or drops or invents an interrupt or a
  time-out), the other flops and the protected arrays (pass: every upset logged or overwritten).
  Its small samples are the tests `top_seu_ctrl` (control-core flops), `top_seu_sup`
  (supervision units; for both no known-issue mark can apply) and `top_seu_array` (protected
  arrays).
- `make synth [SYNTH_TOP=<top>]`: OpenROAD-flow-scripts synthesis and timing (outside CI), with
  the one constraint file `syn/idscp.sdc` of every top.
- `make pnr [PNR_TOPS="<top> ..."]`: the stock OpenROAD flow (`syn/config.mk`, `syn/idscp.sdc`) of
  the bring-up configuration through routing and extraction, then `syn/pnr_check.tcl` on each
  routed design: every net routed, no router DRC violation, no negative setup or hold slack
  (recovery and removal included) at the slow (WC) and fast (BC) corners; fails on any miss or a
  missing report (outside CI). bringup-min is 298,153 cells after synthesis (this revision)
  (`make synth SYNTH_TOP=idscp_top_bringup_min`, parts kept as modules), over 40,000, so it is
  laid out part by part: control core, the compute core as its three units (fetch unit
  `idscp_cmp_fetch`, pipeline `idscp_cp_top`, load-store unit with the D-cache `idscp_dc_top`),
  TCM subsystem and its external-port merge (`idscp_tcm_port_mux`), the periphery as its seven
  units (register fabric, run controller, context queue, watchdog, EMU, interrupt controller,
  status block), AXI manager and subordinate, debug module (`idscp_dm_top`) and reset
  synchronizer (`idscp_reset_sync`, one layout for both instances); only the gates between the
  parts (the top level's four and the periphery's ORs) are in no part. Each part is clocked at
  the insertion budget as a balanced top-level tree would clock it (`syn/cts_latency.tcl`,
  sourced by the flow's clock-tree step), and the hold repair keeps a margin of
  `PNR_HOLD_MARGIN` (15 ps). `make pnr-synth.<top>` runs the synthesis step alone and times the
  netlist before placement.
- `make budgets`: the port budgets between the layout parts (`syn/idscp_budgets.sdc`, generated
  by `syn/gen_budgets.tcl` in OpenSTA from the top level of `make synth
  SYNTH_TOP=idscp_top_bringup_min` and the parts' netlists of `make pnr-synth.<part>`): each
  path between parts gives each part on it an equal share of its slack before placement, so
  the two sides of every path add up to 2,500 ps (checked by the generator on all 5,903
  driver-receiver pairs). `syn/idscp.sdc` also sets minimum input and output delays of 0, a
  BUFx2 driver on every input and four BUFx2 input pins on every output, a reset-tree budget
  (1,000 ps input delay on a part's reset port), and bounds the handshake cells' held words
  with `set_max_delay -ignore_clock_latency` of one destination period (false paths only into
  the synchronizers' first stages). Outside CI.
- `make gls`: the gate-level checks of the synthesized bring-up netlist in Icarus (`dv/gls`,
  outside CI). The netlist carries a record of the revision and of the hashes of every source it
  was synthesized from (`dv/gls/netlist.sh`); the target synthesizes when the netlist is missing
  or with `GLS_SYNTH=1`, and refuses a netlist whose sources differ from the tree's.
- `bash .ci/run` installs the packages (Debian: `gcc-riscv64-unknown-elf`,
  `picolibc-riscv64-unknown-elf`, `device-tree-compiler`, `ccache`; PyPI: `spike`, the Python
  distribution that ships the Spike ISA simulator binary, into `build/venv`) and runs `make test
  elab lint` (timed alone: the per-landing check), then `make formal mutants` (the mutation
  check's baseline reads the results of the first make), then `make coverage`, and prints the
  time of each part. Every Verilator model is compiled through ccache (its own folder, or
  `CCACHE_DIR`), so a mutant build recompiles only the files its fault changed. `make test` runs
  the tests of each shared bench and configuration in a make of its own
  (`test-bench.<bench>_<config>`) and the unit tests in another (`test-units`), so that a
  bench's tests start as soon as it is built.

Tools: Verilator 5.052, slang 11, Verible, Yosys 0.69 with `read_slang`, SymbiYosys, the RISC-V
GNU toolchain and picolibc from Debian, Spike from PyPI.

## Measured results

Figures from the tests of this revision (seed 1); each names the command that measured it.
The customer's targets are at server-main.

| Figure | Target | Measured | Command |
|---|---|---|---|
| One compute hart alone, CRC32 loop from cache, IPC | >= 0.55 | 0.767 | `make test TESTS=top_ipc` |
| Four harts, independent CRC32 loops from cache, aggregate IPC (checkpointing on: every hart's recovery unit active from reset, retire interval 16) | >= 0.85 | 1.000 | `make test TESTS=top_ipc4` |
| Same loops with table and buffer in the DTCM, 1 hart / 4 harts | - | 0.624 / 0.811 | `make test TESTS="top_ipc top_ipc4"` |
| Recovery unit, rollback latency, 469 ROLLBACK commands to four harts running CRC32 loops: kill to the unit's resume redirect (the restore) / ROLLBACK pulse to rollback record / rollback record to the first retire at the checkpoint PC / pulse to that retire | restore about 40 cycles | 36 cycles every time / mean 7.9, max 23 / min 43, mean 44.1, max 50 / mean 52.0 cycles | `make test TESTS=top_rcv_rc4` |
| Recovery unit, commit rate (records per commit point, RCV_INTERVAL at its reset value 16 unless noted): CRC32 loops / random programs with traps, CSR writes and parked accesses / full recovery buffer (RCV_INTERVAL = 0) | - | 15.9 to 16.0 / 3.4 to 5.0 / 3.4 | `make test TESTS="top_rcv_parity top_rcv_rc4 top_rcv_wdt"`, `make test TESTS=top_rcv_rand`, `make test TESTS=top_rcv_full` |
| CRC32 loop with carry-less multiplies (Barrett reduction by clmul and clmulr, 4 bytes per 8-instruction iteration), from cache, same window, 1 hart / 4 harts: IPC; bytes checksummed per cycle | - | 0.720 / 1.000; 0.356 / 0.495 bytes/cycle | `make test TESTS=top_ipc_clmul` |
| 32-word context broadcast to 4 harts, configuration write to the last restart-PC fetch, the driver's `idscp_ctq_broadcast` and `idscp_ctq_restore`, worst of 16 placements (each routine at 0, 2, 4 and 6 bytes from an 8-byte boundary) | <= 200 cycles | 192 cycles (174 to 192) | `make test TESTS=top_ctq` |
| Uncorrectable TCM word: RAM read to record valid / to control-core mip (ITCM, DTCM bank 0, bank 1) | <= 6 cycles | 4 / 5 cycles each | `make test TESTS=top_emu` |
| Memory self-test run length (MBIST_STATUS.busy, polled over APB every few cycles): strap run (March C- and checkerboard, 15 operations per word of the 16,384-word DTCM bank) / debug-port March C- / checkerboard | chapter: 245,769 / 163,849 / 81,929 cycles | 245,769 / 163,848 / 81,930 cycles (within the polling interval) | `make test TESTS=top_mbist` |
| Streaming loads at 20-cycle AXI latency, 4 harts, straight-line loads, steady-state window, four MSHRs | >= 4 bytes/cycle | 3.995 (5 stall cycles in a 4,087-cycle window; missed, known issues) | `make test TESTS=top_stream` |
| Same, 1 hart / unrolled loop 4 harts / unrolled loop 1 hart | - | 3.82 / 3.74 / 3.41 | `make test TESTS=top_stream` |
| Same, 3 harts / 3 harts while hart 4 makes uncached loads and I-cache refills (one of each per about 110 cycles) | - | 3.55 / 3.35 | `make test TESTS=top_stream` |
| D-cache MSHR entry life, allocation to free, at 20-cycle AXI latency | - | 28 cycles (1-hart window; 28 to 38, mean 28.0, over 511 entries in the 4-hart window) | `make test TESTS=top_stream` |
| D-cache store updates per cycle, back-to-back acknowledges | - | 1.00 | `make test TESTS=dc_stupd` |
| Fetch fairness at the ITCM: hart 4 looping in the ITCM beside a `j .` hart in the ITCM, two `j .` harts in the I-cache and the control core's ITCM polling, hart 4's records per 5,000-cycle window | no starvation | 1,240 to 1,251 (the test's bound 70) | `make test TESTS=top_itcm_fair` |
| Fetch fairness at the I-cache lookup port: hart 4 looping in cached code beside a cached `j .` hart, an ITCM `j .` hart and a hart whose blocks all miss in one set, read beats spread by gaps, hart 4's records per 5,000-cycle window | no starvation | 1,897 to 1,955 (the test's bound 154) | `make test TESTS=top_ic_fair` |
| Fetch fairness at the I-cache lookup port, front end alone: the port ready in every second cycle, an ITCM hart selected in every other cycle, hart 4's straight-line code beside a cacheable hart that always wants the port, hart 4's heads per 4,000-cycle window | no starvation | 2,000 (the test's bound 362; none on a copy without the lookup port's turn) | `make test TESTS=fe_fair` |
| AXI exclusives at 20 cycles of AXI latency (streaming mode of the AXI memory), non-cacheable exclusive-capable segment, hart 1 alone: LR/SC pair / AMOADD.W | - | 68 / 57 cycles (D-cache chapter's estimate: about 60 each) | `make test TESTS=top_excl_latency` |
| Trace RAM sink overloaded by four harts in chains of predicted indirect jumps, full addresses and a timestamp in every frame: packets dropped; trace_lost packets and segments in the 1,024 words kept (stop mode) | - | 9,920; 89 and 93, every segment matching the retire records | `make test TESTS=top_trace_ram_drop` |
| Restart behind an uncached load that is never answered (TIMEOUT 0 and 3,000): restart pulse to the new program's first access / longest gap between its records | - | 69 / 19 cycles (the test's bound 64) | `make test TESTS=top_restart_unc` |
| AXI subordinate and APB transfers presented from the first `clk_core` edge C after `rst_core_ni` rises (BOOT_CTRL, MTIMECMP, ITCM and DTCM words, debug ID and SB_ADDR): first handshake, each answered once with its effect | - | edge C+3 | `make test TESTS=top_reset_ports` |
| Control-core cycles (aims of the second pipeline design: load and dependent use <= 3, taken branch and JALR <= 4, JAL <= 3, MUL <= 10, DIV <= 35, replay <= 3 extra): ALU / TCM load / TCM word store / register store / taken forward branch / taken backward branch / JAL / JALR / mul, div (each checked against the control-core chapter's table) | - | 1 / 1 (3 with a dependent use) / 1 / 1 / 4 / 3 / 3 / 4 / 10, 34; a load pair with a single-bit error in each raw word 4, JAL with one in each fetch block 5 | `make test TESTS=cc_directed` |
| Control-core replay: extra cycles of a record per isolated single-bit raw-word error (fetch or load), random programs, ideal responders | <= 3 | worst 3 (182 windows, 2,046 raw-word errors granted) | `make test TESTS=cc_replay_random` |
| Control-core debug halt latency around a replayed or faulting TCM load, ideal responders | - | worst 4 cycles (128 halts; the bench's bound 5) | `make test TESTS=cc_replay_redirect` |
| Interrupt controller: input to meip / claim to next claim | - | 6 / 3 cycles | `make test TESTS=intc` |
| Interrupt controller at the top level: T_THRESHOLD write to meip / claim to its response | - | 3 / 3 cycles | `make test TESTS=top_intc_thresh` |
| EMU corrected event to threshold interrupt (`irq_o`) / to control-core mip | - | 4 / 5 cycles | `make test TESTS=top_emu_thresh` |
| Bring-up: 32-word context broadcast to 2 harts (4-entry queue), configuration write to the last restart-PC fetch, driver routines as linked | - | 353 cycles (283 before the control core's second pipeline design; known issues) | `make test TESTS=top_ctq` |
| Full context queue, harts stopped: refused push / abort / EMU read / watchdog kick, request to response | - | 4 / 4 / 4 / 21 cycles (kick 20 in bring-up) | `make test TESTS=top_ctq_full` |
| Fast page: hart 1 waits in a pop while harts 2..4 pop, read CTQ_STATUS and write heartbeats under a monitoring watchdog | no time-out, each access within its latency | hart 1 waits 10,984 cycles; the other harts' requests accepted at once and answered in the next cycle; no time-out | `make test TESTS=top_fp_wait` |
| Stage-2 watchdog expiry answered with `rst_core_ni` alone: reset request drop after `rst_core_ni` falls; RESET_CAUSE after the reboot | - | 3.2 `clk_aon` cycles (3.4 in bring-up); 0x80010006 | `make test TESTS=top_wdt_reboot` |
| Flops after Yosys synthesis of the triplicated units: three copies of every bit, no other flop but the listed synchronizer stages | all | control core 10,167 = 3 x 3,389 (605 of the bits are the performance monitors); context queue 2,073 = 3 x 691; watchdog 1,125 = 3 x 361 + 42 synchronizer flops; EMU 7,650 = 3 x 2,550 (23 injection registers); interrupt controller 5,732 = 3 x 1,868 + 128 synchronizer flops; run controller 1,077 = 3 x 359; register-bus private segment 4,656 = 3 x 1,552 (with the memory self-test's block); status block 180 = 3 x 60 (19 of the bits are the write-back D-cache's commands and scrubber registers) (server-main parameters; known issues) | `make elab` |
| Formal proofs | all proved | 38 of 38 | `make formal` |
| Gate-level run of the synthesized bring-up netlist in Icarus, every flop and RAM from X: control outputs of `idscp_top` known after reset / CRC32 on both compute harts with the control core | known / right | none unknown in 2,909 samples from cycle 32 after the release / both 0xCBF43926, 2,941 cycles after the release (1,010 s of synthesis, 26 s of compilation, 838 s of simulation, wall clock, beside a layout); netlist of 298,153 cells synthesized at revision 64e99a4 (this revision's bring-up RTL) | `make gls GLS_SYNTH=1` |
| Mutation check: 36 deliberate faults | killed, at most 2 waived | 35 killed, 1 waived (m14, Known issues) | `make mutants` |
| Line / branch coverage of `rtl/` (Verilator statement blocks and if/case/?: arms, all tests merged) | >= 90 % (`make coverage` fails below) | 99.3 % / 98.1 % (all 295 test results of the CI run of 6fd469d) | `make coverage` |
| Test-plan cover points (covergroup and cover-property bins, a cover property counted once per source position and hit by any instance; 47 bins that no shipped configuration can reach excluded with their reasons) | every bin (`make coverage` fails otherwise) | 100.0 % (282 of 282) | `make coverage` |
| SEU samples: control-core upsets changing a result / supervision-unit upsets changing a result, a record, an interrupt or a time-out / array upsets neither logged nor overwritten | 0 / 0 / 0 | 0 of 5 (each counted by the voter) / 0 of 5 / 0 of 15 (10 logged, 5 overwritten, 3 of them in cache lines invalid at the end) | `make test TESTS=top_seu` |
| SEU samples, run time of the copied-run bench at a load of about 20 on 8 cores (two parallel runs) | at most 300 s | `top_seu_ctrl` 67 s, `top_seu_sup` 67 s, `top_seu_array` 162 s (the scrubber pass makes a run 64,412 cycles, 36,464 before) | `make test TESTS=top_seu` |
| SEU reduced campaign (5 bits per group, 5 words per array: 255 injections), scrubber pass, copied golden runs with early stop, revision 0db8e44 (before the release corrections and the next-release features): P_FAIL control core / compute core before and after recovery / supervision units / array upsets neither logged nor overwritten | 0 / - / 0 / 0 | 0 (95 % interval 0 to 0.52) / 0.12 (0 to 0.36) and 0.02 (0 to 0.06; one upset not recovered, known issues) / 0 (0 to 0.52) / 0 (2 logged, 3 overwritten) | `make seu SEU_BITS=5 SEU_ARRAY_WORDS=5` |
| Fault-injection campaign `make seu`, stopped after 500 of its 3,060 injections (10 bits of each flop group, 10 frames each, and 9 array upsets), revision 8d9abab (the release 1.0 RTL as corrected): P_FAIL control core / compute core before and after recovery / context queue / supervision units / other flops; array upsets neither logged nor overwritten | 0 / - / - / 0 / - ; 0 | 0 (95 % interval 0 to 0.31) / 0 and 0 (0 to 0.31) / 0 (0 to 0.31) / 0 (0 to 0.31) / 0 (91 injections); 0 (4 logged, 5 overwritten) | `make seu SEU_JOBS=5` (stopped), `make seu SEU_REPORT_ONLY=1` |
| Fault-injection campaign `make seu`, stopped after 1,000 of its 3,060 injections (20 bits of each flop group so far, 10 frames each, and 19 array upsets), revision 84fe741 (with the recovery unit and the performance monitors; before the write-back D-cache, the memory self-test, the clock gating and the redundant-thread hooks): P_FAIL control core / compute core before and after recovery / context queue / supervision units / other flops; array upsets neither logged nor overwritten | 0 / - / - / 0 / - ; 0 | 0 (95 % interval 0 to 0.17, 200 injections) / 0 and 0 (0 to 0.17) / 0 (0 to 0.17) / 0 (0 to 0.17, 191 injections) / 0 (0 to 0.18, 190 injections); 0 (11 logged, 8 overwritten) | `make seu SEU_JOBS=2` (stopped), `make seu SEU_REPORT_ONLY=1` |
| Fault-injection campaign `make seu`, stopped after 1,200 of its 3,060 injections (24 bits of each flop group so far, 10 frames each, and 23 array upsets), revision 1f8c94c (with the write-back D-cache, the memory self-test, the clock gating and the redundant-thread hooks with the mode's field 0; before the memory self-test block's read-data fix, the clock gates' reset term, the write-back D-cache's exclusive-sequence fixes and the redundant-thread mode in server-main): P_FAIL control core / compute core before and after recovery / context queue / supervision units / other flops; array upsets neither logged nor overwritten | 0 / - / - / 0 / - ; 0 | 0 (95 % interval 0 to 0.14, 240 injections) / 0 and 0 (0 to 0.14, 240) / 0 (0 to 0.14, 237) / 0 (0 to 0.15, 230) / 0 (0 to 0.15, 230); 0 (14 logged, 9 overwritten) | `make seu SEU_JOBS=4` (stopped), `make seu SEU_REPORT_ONLY=1` |
| Fault-injection copied golden runs with early stop against runs of their own to the end, 51 injections over every group (revision 79544e3) | identical results | 0 differences in any field; 20 runs matched a checkpoint and ended as predicted | `dv/seu/run_seu.py --compare` (`doc/seu.rst`) |
| Fault-injection cost per injection (`SEU_JOBS=2`, load about 20): runs of their own / copied with early stop | - | 14.29 / 8.93 CPU-seconds (full campaign about 7.6 CPU-hours) | `make seu` (`cost.txt` of the run folder) |
| Fault-injection runs with the back-door boot against full AXI boots, 82 injections (revision 6c676f2, the earlier firmware sweep) | identical classes | 0 differences, identical run lengths | `dv/seu/run_seu.py --compare` (`doc/seu.rst`) |

Synthesis and timing before placement (ASAP7, slow corner, ideal clocks, no wire parasitics,
`clk_core` 2500 ps, `clk_aon` 10000 ps; units with inputs and outputs constrained at 30 % of the
period, referenced to virtual clocks with the same insertion budget as the real clocks, which
before placement is the same as no latency):

| Top (server-main) | Cells (before the supervision units' triplication) | Worst slack, ps | Worst register-to-register slack, ps | Revision | Command |
|---|---|---|---|---|---|
| `idscp_top` (the complex, 62 SRAM macros), release 1.0 RTL | 501,491 | 303.48 | 303.48 | 730cded (before the next release's features) | `make synth` |
| `idscp_top` (the complex, 70 SRAM macros) with Zba, Zbb, Zbc, Zbs, AXI exclusives and the instruction trace | 562,115 | 270.42 | 270.42 | 64afd97 (before the recovery unit, the performance monitors, the write-back D-cache, the memory self-test, the clock gating and the redundant-thread hooks; not re-measured) | `make synth` |
| `idscp_top` (the complex, 70 SRAM macros) with every feature of server-main, the redundant-thread mode included | 868,236 | -139,667.66 (the synchronized core reset, not buffered before placement, as data into 14 clock-gate enables) | -244.30 (120 failing endpoints) | 897ca17 (before the timing changes below) | `make synth` |
| `idscp_top` (the complex, 70 SRAM macros) with every feature of server-main, the redundant-thread mode included | 898,011 | 269.41 | 269.41 | 40aba41 (before the D-cache MSHRs' per-hart suspect marks and the checkpoint CSR words' injection registers) | `make synth` |
| `idscp_top` (the complex, 70 SRAM macros) with every feature of server-main, the redundant-thread mode included | 903,020 | 386.85 | 386.85 | 64e99a4 (this revision's RTL) | `make synth` |
| `idscp_cc_core` (control core, second pipeline design) | 55,880 | 421.19 | 550.39 | 337adc3 (since then: the retire record's trace fields, the halt cause of a halt with writeback empty; not re-measured) | `make synth SYNTH_TOP=idscp_cc_core` |
| `idscp_cc_core` with the performance monitors (counters triplicated) | 67,309 | 466.84 | 624.26 | e826c48 (the control core's RTL as in this revision; 269.01 / 422.27 at 2b80111, before the CSR write from writeback's first-cycle term) | `make synth SYNTH_TOP=idscp_cc_core` |
| `idscp_dc_top` (load-store unit and D-cache, four MSHRs, AXI exclusives, 20 SRAM macros) | 125,655 | 562.19 | 587.24 | before the write-back D-cache (602.10 / 657.82 before the exclusives) | `make synth SYNTH_TOP=idscp_dc_top` |
| `idscp_dc_top` with the write-back D-cache, the memory self-test collars, the W-stage beat completion and the allocation holds from the store update's flops | 191,423 | 332.13 | 592.34 | 725c4f4, the D-cache files before the MSHRs' per-hart suspect marks (D-cache chapter, Status; 193,756 cells, 262.52 / 305.58 before the allocation holds) | `make synth SYNTH_TOP=idscp_dc_top` |
| `idscp_cp_top` (compute pipeline with Zba, Zbb, Zbc, Zbs) | 80,969 | 77.10 | 582.27 | the Zb branch, before the retire record's trace fields | `make synth SYNTH_TOP=idscp_cp_top` |
| `idscp_cp_top` with the recovery unit and the performance monitors | 226,316 | -51.50 (the fetch-buffer loop, below) | 530.20 | 84fe741 (before the clock gating and the redundant-thread hooks; not re-measured) | `make synth SYNTH_TOP=idscp_cp_top` |
| `idscp_trace_top` (instruction trace, five encoders, 8 KB trace RAM, 8 SRAM macros) | 45,825 | 288.56 | 1,351.64 | this revision's trace files | `make synth SYNTH_TOP=idscp_trace_top` |
| `idscp_emu_top` (triplicated) | 44,662 (19,148) | 662.97 | 1,188.67 | 337adc3 (RTL unchanged since) | `make synth SYNTH_TOP=idscp_emu_top` |
| `idscp_intc_top` (triplicated) | 37,861 (21,172) | 1,108.65 | 1,372.14 | 337adc3 (RTL unchanged since) | `make synth SYNTH_TOP=idscp_intc_top` |
| `idscp_wdt_top` (triplicated) | 5,081 (1,630) | 1,350.83 | 1,888.86 | 337adc3 (since then a header comment only) | `make synth SYNTH_TOP=idscp_wdt_top` |
| `idscp_rc_top` (triplicated) | 5,790 (2,652) | 1,287.07 | 1,770.28 | 337adc3 (RTL unchanged since) | `make synth SYNTH_TOP=idscp_rc_top` |
| `idscp_rb_fabric` (private segment triplicated) | 28,735 (19,425) | 1,067.96 | 1,369.74 | 337adc3 (RTL unchanged since) | `make synth SYNTH_TOP=idscp_rb_fabric` |
| `idscp_ctq_top` | 15,976 | 633.08 | 1,237.38 | before 337adc3 (RTL unchanged since) | `make synth SYNTH_TOP=idscp_ctq_top` |
| `idscp_dm_top` | 13,051 | 833.11 | 1,939.73 | before 337adc3 (the trace window changed it since; not re-measured) | `make synth SYNTH_TOP=idscp_dm_top` |

The complex at this revision (64e99a4, server-main with every feature) meets 2500 ps with the
250 ps margin: worst slack 386.85 ps, no failing endpoint (124,829 registers, 214,958 um^2 of
which 95,856 um^2 are the SRAM macros; 28 minutes of synthesis and timing). The 20 worst
endpoints (386.85 to 394.12 ps) are on the fetch-buffer loop (17: the X stage's hart-number
register through the completion and the issue select into hart 3's fetch-buffer residue
registers) and on the redundant-thread path (3: from an MSHR's line register through the
load-store unit's W stage and the pair's checks into the trailing hart's commit-point registers
`bnd_pc_q`, 393.10 ps). At 40aba41, before the D-cache MSHRs' per-hart suspect marks and the
checkpoint CSR words' injection registers, the complex gave 269.41 ps, all 71 endpoints under
330 ps on the redundant-thread path from a hart's held-store queue through its recovery unit's
busy flag, the store buffer and the load-store unit's W stage into the trailing hart's
`bnd_pc_q` (62 endpoints) or the pair's registers (9). The run at 897ca17 failed (120 endpoints, -244.30 ps
register to register, and the clock-gate enables that took the synchronized core reset as a
term); since then: the recovery unit's kill, trigger hold and pair commit point from flops and a
trailing hart's held-store queue closed by its own commit points only (recovery chapter), the
control core's CSR write from writeback's first-cycle term (control-core chapter), each TCM
writer's encoder before the grant select (TCM chapter), a local reset flop in each clock-gate
enable, the compute front end's issue predecode, which takes the decoder out of the fetch-buffer
loop (front-end chapter), the D-cache's allocation holds from the store update's flops (D-cache
chapter) and the compute counters' pending bits (compute pipeline chapter). At 3c8f496, before
the last four, the complex gave 231.58 ps (the D-cache's store update into the MSHR
allocation, the redundant-thread path, the fetch-buffer loop).

The release 1.0 complex row (revision 730cded, the RTL of the release's layouts in the layout table's last column) meets
2500 ps with more than the 250 ps margin: its worst path, 303.48 ps, runs from the run
controller's run bit through the compute fetch's thread select into the address pin of an ITCM
macro. With Zba, Zbb, Zbc, Zbs, the AXI exclusives and the instruction trace (revision 64afd97)
it gives 270.42 ps (62,000 more cells, eight more SRAM macros for the trace RAM): the I-cache refill's beat register through the fetch unit,
the TCM port and the ITCM arbiter to a data pin of an ITCM macro. The compute pipeline row's
worst path, 77.10 ps, is the fetch-buffer loop between the two compute units: from the fetch-
buffer head input (`insn_i`, 600 ps after the edge) through decode and the issue select to the
pop output (`insn_pop_o`, 550 ps before it), the budget split of `syn/idscp.sdc`; with the
recovery unit and the performance monitors (revision 84fe741) the same loop misses by 51.50 ps
(hart 1's head, through its decoder into hart 3's pop; 16.73 ps on hart 4's), the only two
failing endpoints (Known issues). At revision
8ec37ef the complex gave 315.25 ps; at revision bc80e07, before the control core's second
pipeline design, 212.12 ps on the control core's completion chain into fetch; at c0d6704, before
the watchdog's crossing-up levels, -107,780 ps on the core reset net (37,440 loads, not buffered
before placement) used as data in the watchdog's register-bus ready.
Worst paths of the units (each from an input port at the 30 % input delay unless
named register to register): D-cache with the exclusives `epoch_i` into the exclusive-sequence
state of a parked slot (before them: `fw_window_i` through the M-stage address decode into the
W stage's data register); trace unit a trigger input through an encoder's classification into
the register read data; EMU register-bus request to a bank's counter (register to register: an intake
register through the vote and the severity selection into a bank's record); interrupt
controller register-bus request through a complete to a pending bit (register to register: the
claim target register through the commit check to the owner register); watchdog a register-bus
request into the access crossing's source data register; run controller its wait counter; fabric
a private-segment copy through the disagreement OR to `voter_flag_o`; context queue
register-bus request to the hand-over state register; debug module `penable_i` to `prdata_o`.
The control-core row's worst path runs from the debug halt-request input through writeback's
first-cycle decision into fetch's redirect register (register to register: a PMP address
register into the same register).
Recovery and removal of the asynchronous resets are not in these figures (reset nets are not
buffered before placement); the first flops of the synchronizers, fed from the other clock
group, are listed as crossings and not timed. The report (`build/syn/<top>/report.txt`) groups
failing endpoints by the units their worst paths run between.

Layout of the bring-up configuration (`make pnr`, part by part: the stock flow's floorplan,
placement, clock tree, routing and extraction, then `syn/pnr_check.tcl` at the slow (WC) and
fast (BC) corners: every net routed, no router DRC violation, no negative setup or hold slack,
recovery and removal included). The port budgets (`syn/idscp_budgets.sdc`) are generated at
64e99a4 (the compute pipeline's ports grew by the checkpoint CSR words' injection controls,
unused in bring-up). Fifteen parts are laid out at this revision's RTL with these budgets
(revisions 30db283, 6c212e1 and 5464e5b, whose RTL is this revision's). The fetch unit and the
AXI manager are laid out at revision 6074cc4 (their RTL files as in this revision) with the
budgets generated at 40aba41, and their routed designs pass the present check with this
revision's budgets (the figures in the table; those of the budgets they were laid out with in
parentheses). Clock model of a part (`syn/cts_latency.tcl`, flow files of revision
7409c7d): the top level's balanced tree clocks the part's flops at the insertion budget at every
corner, so the sign-off check measures the routed tree's mean insertion at the register clock
pins at each corner and times that corner with a source latency of the budget minus it; the
flow's repair after the clock tree and after global routing measures its present tree the same
way and repairs setup with the slow corner's balance and hold with the fast corner's. Also a 15
ps hold-repair margin (`PNR_HOLD_MARGIN` of `syn/pnr.mk`) and fixed dies for the two smallest
parts and for the debug module (sized by its pins). The runs are one at a time.

| Part (bring-up) | Cells after synthesis | Result | WC setup / hold worst slack, ps | BC setup / hold worst slack, ps | Layout |
|---|---|---|---|---|---|
| `idscp_reset_sync` (reset synchronizer, both instances) | 6 | pass: 0 of 17 nets unrouted, 0 DRC | 86.62 / 68.81 | 173.67 / 30.86 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (2 minutes); at the release RTL 6 cells, 86.62 / 68.81 and 173.67 / 30.86 (earlier clock model (flow files of 4388c43), checked with the present check) |
| `idscp_rb_status` (status block) | 627 | pass: 0 of 917 nets unrouted, 0 DRC | 589.75 / 81.43 | 696.08 / 29.48 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (2 minutes); at the release RTL 614 cells, 574.24 / 23.92 and 683.37 / 4.02 (earlier clock model (flow files of 4388c43), checked with the present check) |
| `idscp_tcm_port_mux` (TCM port merge) | 701 | pass: 0 of 1,640 nets unrouted, 0 DRC | 59.66 / 31.91 | 188.80 / 15.28 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (3 minutes); at the release RTL 701 cells, 55.84 / 31.54 and 185.13 / 12.09 (earlier clock model (flow files of 4388c43), checked with the present check) |
| `idscp_rc_top` (run controller) | 3,268 | pass: 0 of 4,071 nets unrouted, 0 DRC | 114.76 / 86.32 | 242.93 / 32.06 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (4 minutes); at the release RTL 3,292 cells, 70.87 / 22.42 and 192.43 / 4.63 (earlier clock model (flow files of 4388c43), checked with the present check) |
| `idscp_ctq_top` (context queue) | 4,510 | pass: 0 of 5,362 nets unrouted, 0 DRC | 214.20 / 90.83 | 554.08 / 34.36 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (5 minutes); at the release RTL 4,360 cells, 215.26 / 20.54 and 566.51 / 1.36 (earlier clock model (flow files of 4388c43), checked with the present check) |
| `idscp_wdt_top` (watchdog) | 4,361 | pass: 0 of 5,096 nets unrouted, 0 DRC | 689.18 / 57.54 | 973.02 / 26.49 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (5 minutes); at the release RTL 4,361 cells, 680.02 / 56.86 and 948.57 / 25.64 (second layout from the clock tree on (placement of the first), present flow (the first failed the present check)) |
| `idscp_axis_top` (AXI subordinate) | 5,791 | pass: 0 of 6,684 nets unrouted, 0 DRC | 55.71 / 78.12 | 258.73 / 27.98 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (5 minutes); at the release RTL 5,791 cells, 52.89 / 76.95 and 252.30 / 28.73 (second layout from the clock tree on (placement of the first), present flow (the first failed the present check)) |
| `idscp_dm_top` (debug module) | 9,180 | pass: 0 of 11,909 nets unrouted, 0 DRC | 122.66 / 82.29 | 264.06 / 28.36 | revision 5464e5b (this revision's RTL), this revision's budgets, present flow, a 70 x 70 um die sized by its 2,697 port bits (40 % utilization left too few pin positions), whole (9 minutes); at the release RTL 8,527 cells, 116.99 / 20.25 and 268.11 / 5.08 (earlier clock model (flow files of 4388c43), checked with the present check) |
| `idscp_intc_top` (interrupt controller) | 11,252 | pass: 0 of 13,253 nets unrouted, 0 DRC | 486.13 / 62.51 | 891.82 / 25.89 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (9 minutes); at the release RTL 11,252 cells, 521.79 / 61.29 and 910.15 / 27.27 (second layout from the clock tree on (placement of the first), present flow (the first, flow files of 3602fde, failed the present check)) |
| `idscp_axim_top` (AXI manager) | 14,906 | pass: 0 of 17,897 nets unrouted, 0 DRC | 120.85 / 89.57 (69.85 / 89.57 with the budgets of 40aba41 it was laid out with) | 267.14 / 33.97 (same) | revision 6074cc4 (its RTL files as in this revision: with the write-back D-cache's acknowledge and the exclusives), present flow, whole (23 minutes), checked with this revision's budgets; at the release RTL 14,307 cells, 66.91 / 24.38 and 225.56 / 1.15 (earlier clock model, checked with the present check) |
| `idscp_tcm_top` (TCM subsystem) | 20,565 | pass: 0 of 21,842 nets unrouted, 0 DRC | 7.55 / 68.61 | 384.26 / 17.49 | revision 5464e5b (this revision's RTL), this revision's budgets, present flow, whole (20 minutes); at revision 3c8f496 (the same RTL files) with its budgets 4.83 / 65.22 and 366.34 / 9.57; the release RTL's best of three layouts missed, -29.60 ps WC setup |
| `idscp_cmp_fetch` (compute fetch unit: front end and I-cache) | 27,721 | pass: 0 of 29,880 nets unrouted, 0 DRC | 24.51 / 57.98 (21.51 / 57.98 with the budgets of 40aba41 it was laid out with) | 253.88 / 16.37 (same) | revision 6074cc4 (its RTL files as in this revision: with the front end's issue predecode), present flow, whole (36 minutes), checked with this revision's budgets; at the release RTL 22,638 cells, 14.64 / 56.94 and 256.23 / 21.57 |
| `idscp_emu_top` (EMU) | 25,040 | pass: 0 of 35,047 nets unrouted, 0 DRC | 57.72 / 89.95 | 189.98 / 32.61 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (24 minutes); at the release RTL 25,040 cells, 9.78 / 92.04 and 130.94 / 32.70 (present flow) |
| `idscp_rb_fabric` (register fabric with the private segment) | 34,301 | pass: 0 of 41,461 nets unrouted, 0 DRC | 455.51 / 101.85 | 624.07 / 41.85 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (31 minutes); at the release RTL 28,735 cells, 467.06 / 100.87 and 653.70 / 41.34 (present flow) |
| `idscp_dc_top` (load-store unit with the D-cache) | 50,245 | pass: 0 of 50,935 nets unrouted, 0 DRC | 51.25 / 76.43 | 213.66 / 27.67 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (44 minutes; 25 minutes of detailed routing, peak 18.6 GB, 8 cores); at the release RTL 47,927 cells, 52.03 / 86.74 and 260.51 / 29.50 |
| `idscp_cp_top` (compute pipeline with its register files) | 51,170 | pass: 0 of 53,386 nets unrouted, 0 DRC | 23.96 / 53.08 | 157.53 / 26.02 | revision 30db283 (this revision's RTL), this revision's budgets, present flow, whole (48 minutes; 31 minutes of detailed routing, peak 17.2 GB, 6 cores); at the release RTL 49,111 cells, 29.96 / 53.19 and 126.57 / 25.98 |
| `idscp_cc_core` (control core) | 55,044 | pass: 0 of 63,229 nets unrouted, 0 DRC | 4.11 / 128.59 | 372.31 / 49.68 | revision 6c212e1 (this revision's RTL), this revision's budgets, present flow, whole (52 minutes; 31 minutes of detailed routing, peak 19.7 GB, 6 cores); at the release RTL 55,496 cells, 4.93 / 123.77 and 357.85 / 47.97 |

Every part of `make pnr` is laid out and passes. At this revision, one layout at a time on a
machine without other work, the whole layouts took 2 to 9 minutes for the nine parts under
12,000 cells, 20 minutes for the TCM subsystem, 23 to 36 minutes for the AXI manager, the EMU,
the register fabric and the fetch unit, 44 minutes for the load-store unit, 48 for the compute pipeline and 52 for the control
core (31 minutes of detailed routing, peak 19.7 GB, 6 cores). The control core
(55,044 cells) is over the architecture's size of about 45,000 cells for one layout; it is kept
whole because its core-level registers (the debug access register, the voter counter) sit in no
sub-unit. Its worst WC setup slack, 4.11 ps, is at fetch's redirect PC register (4.93 ps at a
PMP configuration register at the release RTL); the compute
pipeline's, 23.96 ps, at the load-store request output `lsu_req_o` (29.96 ps at the release
RTL, at the fetch-buffer pop output `insn_pop_o`).

The release RTL's layouts (the table's last column) were made with earlier forms of the check
and of the clock model: the earlier check kept the source latency that the clock-tree step had
set from its placement estimate of the part's tree and timed an input's setup capture and an
output's hold launch with the fast corner's value (optimistic by up to about 200 ps at an
input's hold at the fast corner); under the present check the watchdog, the AXI subordinate and
the interrupt controller then needed a second layout from the clock tree on, and the TCM
subsystem's first layout failed. Before the budgets the parts were laid out under 30 % port
budgets (revisions c0d6704 and earlier).

## Known issues

One list: features not yet built, targets missed, tests that are missing, and weaknesses found
by review or by the tests. Each line gives its reason. No line is a known hang or data
corruption of the release.

- Clock gating, timing and synthesis: the enables are a few gates after flops (the chapters
  name them), so that they settle in the first half of the cycle as the cell needs (the reset
  term is a local flop that the reset sets); in the complex's synthesis at 64e99a4
  (synthesis table) every enable meets its check, and the
  layout flow's clock-tree synthesis through the ASAP7 ICG cells has not been run (bring-up,
  the laid-out configuration, has no gate). The simulation cannot show an enable that settles
  late: the behavioural cell samples it at the falling edge with zero delays.
- Clock gating, fault injection: the enable flop of each behavioural clock gate (a falling-edge
  flop) is a target of the campaign's flop groups like any other flop; an upset of it opens or
  closes its gate for one cycle (in the cell: a latch upset), which can drop one write of a
  register file, fetch buffer, return stack, divider, fill buffer or debug register. Of the
  campaign, only its stopped run at revision 1f8c94c (1,200 of 3,060 injections, all passed)
  had the gates; whether its sample drew an enable flop was not counted.
- Recovery unit, tests: the parity-stop cases of `cmp_directed`, `top_fw_kill` and `top_emu`
  test the stop on harts started with checkpointing disabled (their RCV_ENABLE bit cleared
  before the start); a parity error on a hart with checkpointing active rolls it back, which
  `top_rcv_parity` tests. `top_rcv_ecc` tests the SECDED correction of the log (at the commit)
  and of the checkpoint file (at the restore) and the escalation by a double-bit error in each,
  with errors planted through the bench's back door and through each hart's log and checkpoint
  file injection registers, armed by the control-core firmware. Its program waits in WFIs, so
  it is compared with the reference model, not Spike. `top_rcv_csr` tests the checkpoint CSR
  words (CSR-flop upsets undone by a rollback, a corrected single-bit error of a copy word with
  its event, an escalation by a double-bit error), planting both by force; `top_rcv_csr_inj`
  plants the copy words' errors only through each hart's injection register of its checkpoint
  CSR words (INJ[19..22] in server-main), armed by the control-core firmware. Not tested: a
  SECDED error in a commit that a later commit point extends, or met while another hart's event
  waits on the unit's event port. `top_rcv_seq`, `top_rcv_escalate` and
  `top_rcv_hold` make their
  parity errors by forcing a read port of the register file, not through the injection block.
- Redundant-thread mode, design: the pair's checkpoint takes only register writes whose
  signatures agree, CSR writes are compared (address and data), and so are the PC and the
  class of every record with a CSR effect (recovery chapter, Register-write signatures and
  Checks at the trailing hart). Not compared: the cause and `mtval` of a trap by the
  instruction's own exception. A misaligned access at an address computed from a register word
  that an upset changed without a write writes that address into the trailing hart's `mtval`,
  whose CSRs the pair's checkpoint copies; a later read of `mtval` makes the signatures differ
  and rolls the pair back, but to a checkpoint after the trap, so both harts keep the wrong
  value. A divergence of several register writes whose differences cancel in the signature
  escapes (2^-32 for independent random differences; one differing write is always found). A
  debug halt, a resume and a cleared RUN bit of the trailing hart are no commit points, and
  the debugger's register writes enter neither hart's signature: an abstract write to one hart
  makes the pair diverge until a compare finds it, or the register is written again first.
  The trailing hart commits after every load value queue entry: `top_rtm_base` 7,315 commit
  points of hart 2 for 63,672 records (8.7 records per interval; harts 3 and 4 alone in the
  same run 15.9), with the thread's IPC that of the harts alone (0.250).
- Redundant-thread mode, tests (`top_rtm_smoke`, `top_rtm_base`, `top_rtm_other_writer`,
  `top_rtm_atomic`, `top_rtm_mismatch`, `top_rtm_csr_mismatch`, `top_rtm_irq`, `top_rtm_slack`,
  `top_rtm_ctrl`, `top_rtm_rollback`, `top_rtm_csr_data`; `doc/testplan.rst`): they check a
  pair's one thread of work (records of both harts against each other, the leading hart
  against the model and Spike from its start, every store once over AXI, results), loads under another writer, AMO, LR and SC (success and
  failure) in the DTCM and counter reads through the load value queue, interrupts, the slack
  bounds under debug halts, the mismatch kinds 1, 2, 4 (a mark's PC), 5 (a CSR read's address
  and a CSR write's data) and 6 with the pair's rollback, the pair's other rollback triggers
  (ROLLBACK commands to either hart, register-file parity errors of either through the injection
  block, the watchdog stage-1 time-out of either) and its escalation by a second trigger for one
  checkpoint (a forced parity error) with the restart of both harts, the register rules and the
  start, stop and restart protocol (a restart of the trailing hart alone
  leaves the pair unchecked until both harts are restarted together, as the chapter leaves its
  results undefined). Not covered: the mismatch kind 3 (interrupt point), which no program can
  provoke (the trailing hart issues instruction n only after the leading hart's record n, so an
  IRQ entry n is in the queue when a divide n first passes M, and the trailing hart takes the
  interrupt there), the kind 4 of any other cause than a mark's PC as an expected event, the
  compare of a mark's class alone (two records of one PC are one instruction), a directed kind 6
  at each of its two compares (the count-down of `top_rtm_mismatch` does not record whether an
  entry's compare or the caught-up point's found it), an escalation of a pair by a double-bit
  error, a restart through the context queue after an escalation, a parity error of a leading
  hart whose trigger the trailing hart cannot take, faults, context-queue pops, uncached loads
  and atomics to external memory through the queue, mip read through the queue against Spike, a
  restart of the trailing hart after the leading hart's, and the latency from the trailing
  hart's W cycle to the kill or the mismatch event (no port shows that cycle; the tests report
  the cycles from the event to each hart's rollback record, and the thread's IPC with four harts
  on the core). The trailing hart is not stepped through a reference model: its kept records are
  compared with the leading hart's and with Spike at the end of the run, so a divergence is
  reported at the end, not at its record. `top_rtm_other_writer` and `top_rtm_csr_mismatch`
  compare the pair with the reference model, not with Spike (a log of the program's first
  buffer; a loop that a testbench write ends). In `top_rtm_ctrl` only the stores of the harts
  alone are counted on AXI (the pair's thread runs several times there).
- Recovery unit, design: the writable CSRs have a SECDED copy (seven words in flops per hart,
  not in the checkpoint RAM), and every rollback writes it back into the CSR file. The CSR flops
  themselves have no check bits: an upset of one is not detected, and lasts until the next
  rollback, a write of the CSR or a restart; an upset in the cycle between a CSR change and its
  copy (for an abstract CSR write, during the rest of the debug halt) enters the copy.
  The instruction trace encoder treats a rollback record as a trap record (it does not undo the
  packets of the records the rollback undoes). A trigger that finds its hart parked on an access
  that may already be performed waits for that access's completion, without a bound of its own:
  an AXI access ends by the AXI manager's response time-out (none with TIMEOUT = 0), a
  context-queue pop on an empty queue by a word, the queue's abort or a restart (the quiesce
  time-out forces a restart of a hart that does not quiesce). In the complex's synthesis at
  64e99a4 (synthesis table) the redundant-thread path through the unit gives 393.10 ps (the
  complex's worst is the fetch-buffer loop, 386.85 ps; at 40aba41 this path was the worst,
  269.41 ps); the paths to watch are the held-store compare of the M-stage load (into
  the store buffer's overlap output) and the rollback kill (into every kill term of its hart).
  Memory ordering with checkpointing: a hart's stores become visible to the other harts and the
  buses only at the commit of their interval (by default within 16 records, earlier at a park,
  a FENCE, a trap, a stop or a halt), and released stores do not merge in the store buffer; the
  fairness tests found that a hart stopped by its run bit kept its last interval's stores held
  (now a commit point).
- Memory self-test, tests: of the test plan's section "Memory self-test", this revision runs the
  strap run with the boot that follows, a refused start and planted stuck-at faults of four
  arrays under March C- and the checkerboard against the test's own model of the elements
  (`top_mbist`), the TCM row remap of the three RAMs (`tcm_remap`), and the tests written from
  the chapter by a second author (`top_mbist_pass` to `top_mbist_off`, below). Not tested: the
  operation-stream probes (element order, backgrounds and address bounds are seen only through
  the first failures of planted faults), the byte strobes of the window's writes, and the remap
  across a self-test (REMAP is written by the control core, which a debug start needs held, and
  the core reset before a strap run clears it).
- Memory self-test, design: a debug-port start is taken only while the control core is held by
  the boot hold, so no hart can use a tested array; the D-cache, the checkpoint files, the
  recovery logs and the trace RAM rely on that (their request paths are not stalled; assertions
  check that no access reaches a tested array), while the TCM ports wait (grants blocked, init
  engine rerun) and the I-cache refuses lookups. A test destroys the contents of every tested
  array (the TCMs are re-initialised to zero, so an image the SoC loaded before the test is
  lost). The result registers are single flops (an upset changes a reported result); the fence
  and the control-core hold each need two flops to flip. The spare rows, the register files,
  the predictor, the BTB and the cache valid bits (flops) are not in the test. One spare row per
  TCM RAM; the remap moves no contents (firmware restores the row). In the complex's synthesis at
  64e99a4 (synthesis table) none of the 20 worst endpoints (386.85 to 394.12 ps) is at a macro
  pin; the paths to
  watch are the select broadcast from the controller into
  each collar's RAM-port multiplexer, the 312-bit compare and lowest-bit search of the D-cache
  data collars (two register stages) and the remap row compare on the TCM RAM address (into a
  flop). The private segment of the register bus builds its per-block
  arbiter and queues for every block index, present or not (as for the compute-core block
  before): in bringup-min the absent BLK_MBIST block's queues are built too, and their
  triplicated registers carry keep attributes; whether synthesis removes them (their inputs are
  constant) was not measured.
- Redundant-thread mode (server-main): the mode's tests are listed above (test plan, section
  Redundant-thread mode, with the runs); the bring-up configuration has no recovery unit, and
  the new terms of the compute pipeline are generated only with `Cfg.rtm`. By design: a mismatch on an
  access that the leading hart performed after commit (and a parity error of the trailing hart
  before it retires that access) re-executes the access; a restart of one hart of a pair
  alone, and an abstract register or CSR write of the debugger to one hart, leave the pair out
  of step; the stop order (leading hart first, then the trailing hart at a lag of 0) is the
  firmware's; the leading hart's own checkpoint file is not kept in the mode, so firmware
  restarts both harts after clearing a pair's bit. The queues are flops (per pair 16 x 155 and
  8 x 76 bits, and two 32-bit signature registers). In the complex's synthesis at 64e99a4
  (synthesis table) the mode's path from an MSHR's line register through the load-store unit's
  W stage and the pair's checks into the trailing hart's commit-point registers gives 393.10 ps,
  three of the 20 worst endpoints (the others on the fetch-buffer loop); at 40aba41 the mode's
  path from a hart's held-store queue through the store buffer was the complex's worst, 269.41
  ps (all 71 endpoints under 330 ps); the paths to watch are
  the M-stage checks (three candidate entries per queue, with the signature candidates: two
  signature steps and a 32-bit equality) with their late select by the W record, the
  signature step after the leading hart's W-stage write data (from the load-store unit's
  response), and the trailing hart's W-stage value and interrupt multiplexers.
- Not finished: the full fault-injection campaign (`make seu`, 3,060 injections with the
  supervision group; about 7.6 CPU-hours with the copied golden runs and the early stop). It ran
  at revision 8d9abab (the release 1.0 RTL as corrected) to 500 injections and at revision
  84fe741 (with the recovery unit and the performance monitors) to 1,000 injections and at
  revision 1f8c94c (with the write-back D-cache, the memory self-test, the clock gating and the
  redundant-thread hooks, the mode's field 0) to 1,200 injections, each time in a copy of the
  tree beside a layout and other builds (about 10 minutes per batch of 100 injections on 2 to 4
  jobs), and was stopped to free the machine; every injection run passed (measured-results
  table). No run reached the end, and none has a figure of this revision's RTL: no campaign
  ran with the redundant-thread mode on (server-main sets it since), the recovery unit's
  injection registers or the CSR checkpoint copy, so their queues, signatures, checks and
  copies are not in any figure. The reduced campaign (255 injections) passed at
  revision 0db8e44.
- Fault injection, compute core: in the reduced campaign one upset of hart 3's fetch PC (bit
  31 of `u_cmp.u_fetch.u_fe.pc_q[2]`, frame 2) was not recovered by the watchdog restart (class
  `CLS_NOT_RECOVERED`: a result wrong or the hart abandoned after one restart; the same bit in
  five later frames was recovered). Not traced. The compute core is not triplicated; its
  recovery is the watchdog's restart, and the figure after recovery has no target.
- Fault injection: TCM upsets are drawn from the words the sweep's scrubber pass reads (every
  ITCM row and the first 4 KB of DTCM bank 0); DTCM bank 1 is neither drawn nor swept (the walk
  reaches it only after all of bank 0, at least 32,768 more cycles per run). The scrubber pass
  takes about 35,000 cycles, not its 18,432-cycle minimum: the walk gets only the cycles in which
  no port requests the RAM, and the control core's poll loop fetches from the ITCM in most
  cycles. Early stop ends only runs whose whole state hash (64 bits) returns to the golden run's:
  control-core, triplicated-copy and logged upsets, and upsets of state that is never rewritten,
  always run to the end. The copied-run method needs a single-threaded model and POSIX `fork`.
- Fault injection: most cache upsets fall in lines that hold no valid data at the end of the run;
  they are classed overwritten (a fill writes the whole line before its valid bit, no check or
  read path reaches an invalid line; the injector fails a line that turns valid without the bit
  being written); the directed upsets of `top_seu_array` cover valid lines. The upsets of
  the compute core, the context queue and the other units are measured by `make seu` only, no
  longer by a sample in `make test`. The design's assertions are off from the upset to the end of
  its run. A register-file upset that stops a hart in the sweep makes the control core wait its
  200 polls (about 8,500 cycles). The array classification names internal signals of the caches,
  the compute pipeline and the RAM wrappers, so a rename there stops the fault-injection bench's
  build until the generator (`dv/seu/gen_seu_targets.py`) follows. The campaign's revision is
  `git describe --dirty` of the whole tree, so any edit of the tree stops a resume.
- Layout (`make pnr`, bring-up, part by part; layout table): every one of the 17 parts is laid
  out and passes the present check: 15 at this revision's RTL with this revision's budgets, the
  fetch unit and the AXI manager (laid out at 6074cc4, their RTL as in this revision) checked
  with this revision's budgets. At the release RTL the TCM subsystem missed in three layouts
  (best -29.60 ps WC setup at ITCM macro data pins, on the path from the compute fetch port's
  request through the ITCM arbiter's grant and the SECDED encoder); with each writer's encoder
  before the grant select it passes with 7.55 ps at this revision (WC hold 68.61 ps, BC 384.26 /
  17.49 ps), its worst setup endpoint in the scrubber's write-back index. The bring-up
  complex's synthesis at 64e99a4 (`make synth SYNTH_TOP=idscp_top_bringup_min`, the
  budgets' source; 298,153 cells) meets 2500 ps with 91.10 ps of worst slack (33.81 ps at
  40aba41), from an ITCM macro's read data through the control core's fetch predecode into its
  decode PC register, under the 250 ps margin that the server-main complex is held to. The control core is laid out whole at 55,044 cells,
  over the architecture's size of about 45,000 cells for one part, and passes with 4.11 ps of
  WC setup slack. Method: the budgets are from
  timing before placement without wire parasitics (the wires between the parts are not
  budgeted); the gates between the parts (four of the top level's, and the periphery's event and
  interrupt ORs: 7 cells in all) are in no part and keep their own delay; the reset-tree split
  (250 ps to the synchronizer's output, 750 ps between the parts) is a fixed budget, not
  measured; each part is timed as the top level's tree would clock it at each corner, from the
  mean insertion at its register clock pins (a macro's or a flop's own distance from that mean
  is the part's skew and is timed); no top-level clock tree is built and no assembled layout is
  timed. After an RTL change the budgets are regenerated by `make synth
  SYNTH_TOP=idscp_top_bringup_min`, `make pnr-synth.<part>` of every part and `make budgets`.
- Timing of the complex (`make synth`, server-main, revision 64e99a4, before placement): 386.85 ps
  of worst slack, 136.85 ps over the 250 ps margin, on the fetch-buffer loop (synthesis table;
  269.41 ps at 40aba41 on the redundant-thread path); ideal clocks, no wire parasitics, one
  synthesis run per revision. No layout of the server-main
  complex or of its parts was made.
- Control core alone (`make synth SYNTH_TOP=idscp_cc_core`, with the performance monitors,
  revision e826c48, the control core's RTL as in this revision): 466.84 ps of worst slack (the
  halt-request input through writeback's first-cycle decision into fetch's redirect register),
  624.26 ps register to register; with its two TCM grant inputs at their arrival in the complex
  (1,340 ps of input delay, a constraint made for the measurement only) 456.17 ps. One synthesis
  run each, before placement (control-core chapter, timing).
- Control core, second pipeline design (control-core chapter): JAL and backward branches are
  predecoded as each instruction enters the two-entry instruction buffer and redirected when it
  reaches the buffer's head, not as a 64-bit block enters the fetch queue (that point is at most
  about 1 ns after the RAM output), so JAL and a taken backward branch cost 3 cycles (aims met).
  ITCM fetch runs at most two blocks ahead of the aligner (external code four): with four, each
  redirect restarted four mostly dropped ITCM reads that the ITCM arbiter serves before the
  compute harts' instruction port, and the broadcast's worst case was 212 cycles. The early TCM
  read of a load is not gated by PMP (a denied read is performed and its data discarded). An
  interrupt that becomes pending while a multiply or divide is in writeback is taken one
  instruction later; a WFI in its first writeback cycle behind a busy multiply or divide
  completes one cycle after a halt request. `idscp_cc_core.sv` is 745 lines (637 without
  comments and blank lines, mostly instance connections and cover properties), over the
  600-line guideline. Earlier attempts, for the record: two of the first organisation missed
  2500 ps by 326.01 and 497.89 ps; a first attempt at this design without the registered
  redirect gave 122.73 ps of worst slack and a broadcast of 211 cycles.
- Target missed: streaming loads, four harts, four MSHRs, 3.995 bytes/cycle against 4
  (`make test TESTS=top_stream`: 5 stall cycles in the 4,087-cycle window, all at the start of
  the four cold streams, which run in step: their four demand misses hold every MSHR, the entries
  free 3 cycles apart, two second-line prefetches are 3 and 6 cycles late behind the request
  spacing (one request per four cycles) and one younger load of a parked hart is killed; two
  third-line loads park one cycle before their line arrives; from then on the streams are out
  of step and no cycle is lost). A load completes from the fill beat that arrives in its own W
  cycle, and a stream's next prefetch is held in a pending-prefetch register until an entry
  frees. A cycle model of the start-up (outside the repository: the memory's burst order, 25
  cycles from allocation to the first beat, one line a 3 cycles into the line-write register)
  found no schedule of second-line requests from the harts' first loads on that avoids a late
  line with four MSHRs; only a request from the demand miss itself, before any load reaches W,
  would (D-cache chapter, Known limitations). Measured and not kept: an entry reused in its last
  beat's cycle (3 stall cycles, but -162.53 ps in the D-cache's synthesis and a lost stale-wait
  case of `dc_lwr`), a pending prefetch exempt from the spacing (6 stall cycles). Earlier designs:
  the entry held until two cycles after its array write gave 3.78; the entry free at its last
  beat without the W-beat completion 3.98 (19 stall cycles). In the steady state each hart holds
  an MSHR 28 of every 32 cycles. A demand miss of another hart can wait up to about 8 cycles
  behind a single stream's prefetches, which may hold all four entries (D-cache chapter).
- Bring-up: the 32-word broadcast to 2 harts (4-entry queue, routines as linked) takes 353
  cycles with the control core's second pipeline design, 283 before (`make test TESTS=top_ctq`,
  bring-up run; no target in bring-up). A refill round may push only into an empty queue; the
  core now reads STATUS 2 cycles sooner after its pushes (p+13 instead of p+15), one cycle before
  the second hart's last pop (p+14), so every refill round polls twice (45 cycles instead of 31;
  control-core chapter, Performance). Two `nop` before that read in `idscp_ctq_broadcast` gave
  259 cycles in a trial build, with no cycle of margin; not adopted.
- Weakness: the 32-word broadcast meets its target by 8 cycles at its worst placement (192 of
  200, `make test TESTS=top_ctq`; 190 before the fetch-port turns). The compute harts' pops
  set the pace, and the control core's ITCM fetches are served first at the ITCM arbiter. The
  queue takes one pop per cycle across the harts, so a broadcast to k harts needs at least k
  cycles per word.
- Compute pipeline alone (`make synth SYNTH_TOP=idscp_cp_top`, revision 84fe741, with the
  recovery unit and the performance monitors): worst slack -51.50 ps on the fetch-buffer loop
  under the generic 30 % port budgets (hart 1's head `insn_i` through its decoder and the issue
  select to hart 3's pop `insn_pop_o`; -16.73 ps to hart 4's), 530.20 ps register to register;
  226,316 cells, 28,335 flops (the recovery unit's held stores, logs and checkpoint files are
  flop arrays below the RAM wrapper's macro threshold, about 25,000 cells per hart; the
  performance monitors 10,817 cells per hart). The loop runs between two layout parts, so its
  real figure is the complex's: in the complex's synthesis at 64e99a4 (synthesis table) it is
  the worst path, 386.85 ps (17 of the 20 worst endpoints: the X stage's hart-number register
  through the completion and the issue select into hart 3's fetch-buffer residue registers); at
  40aba41 no endpoint under 330 ps was on it. The issue predecode of the fetch buffer (compute-core front end chapter) takes the decoder
  out of this loop: `make synth SYNTH_TOP=idscp_cp_top` on that change before its merge with
  the recovery unit's timing changes gives the pipeline's part of the loop 725.97 ps of slack
  (compute pipeline chapter, Verification status); not measured at this revision.
- Compute front end alone (`make synth SYNTH_TOP=idscp_fe_top`, server-main, generic 30 %
  port budgets): worst slack -18.04 ps (61.77 ps before the fetch-port turns) on the
  thread-select path from `seg_attr_i` at the 30 % input budget through the BTB into a PC
  register; register to register 588.84 ps (673.44 before); 45,264 cells. The turns add
  eligibility terms from flops and, for the ITCM harts, the lookup port's ready; one synthesis
  run, before placement, not rerun with the layout parts' budgets.
- Compute front end: a 32-bit instruction that straddles two fetch blocks is always presented
  through the residue register; the fetch buffer's two-entry straddle path (with its second-half
  fault flag) is never reached (`make test TESTS=top_cmp_ifault`: 0 of about 4,700 straddling
  pops counted by a probe; a pdr proof of `idscp_fe_top` in a scratch tree, not in `make
  formal`, agrees): dead logic, kept; the front-end chapter describes that path.
- Compute front end: `top_ic_fair` (server-main only: the pattern needs a hart at the ITCM and
  two at the lookup port) makes the harts compete for the I-cache lookup port in single free
  cycles: a hart whose blocks all miss in one set keeps refilling, the AXI memory spreads the
  read beats, so the port is free in single cycles between beat writes (1,321 and 1,375 of them
  per run, 336 and 388 lookups of the looping hart in them), and an ITCM hart is selected in the
  busy cycles. Its bound (154 records per 5,000-cycle window, 1,897 to 1,955 measured) and
  `top_itcm_fair`'s (70, about 1,240 measured) catch a starvation, not a smaller loss of
  fairness. On a scratch copy of the front end without the lookup port's turn (its waiting
  mask tied to 0, so one round-robin pointer serves both ports) it passes with about the same
  figures (at least 1,885 records of hart 4 per window): the port is not ready in only about
  18 % of the cycles (one missing hart's refill round trips; two refill slots), so the looping
  hart finds free runs of several cycles between the single ones. The front-end unit test
  `fe_fair` makes the pattern at the lookup port itself (ready in every second cycle, an ITCM
  hart selected in every other cycle, a cacheable hart and hart 4 competing for the ready
  cycles) and checks hart 4's heads per window against the front-end chapter's bound: it passes
  on the RTL (2,000 heads per 4,000 cycles, bound 362) and fails on that copy (no head of hart 4
  in any window).
- D-cache park port: an uncached load of a hart's present epoch (after a restart pulse without
  an epoch change, or four epochs earlier: the epoch has 2 bits) still holds the hart's next
  uncached load, as the two share the AXI ID. A committed device store that is never
  acknowledged (a subordinate that never answers, with TIMEOUT 0, which disables the time-out)
  keeps the hart's store-buffer busy flag up: after a restart the hart's FENCE and
  non-speculative accesses wait for it (committed stores drain by design; with a non-zero
  TIMEOUT the time-out ends the wait).
- Watchdog crossing cell: `idscp_cdc_handshake`'s `src_ready_o` is high while its source side is
  in reset; the watchdog halves offer no word then (assertions in `idscp_wdt_aon`), which keeps
  the held word whole. Its triplicated held word has no reset: its copies may disagree before
  the first clock edge (in reset). `wdt_xrst_cells` takes some expected values (FLAGS after a
  reset, whether an event crossed) from its probes of the cells.
- D-cache and AXI manager: a fill whose AXI ID is blocked by the timed-out ID table (the same
  hart, epoch and fill tag as a fill that timed out) waits at the D-cache's one fill port and
  holds the fills of every hart behind it until the late response arrives or firmware retires
  the table; a restart of the hart does not release it. The D-cache takes another free entry
  (tag) for a hart whose fill through an entry ended in error in the same epoch, so this needs
  one time-out per entry (four in server-main, two in bring-up) by one hart in one epoch
  (D-cache chapter, Fill path). The bring-up run of `top_axi_xtab` hung on it (the trap handler's
  first fill after the timed-out one reused tag 0) before the entry choice was added.
- AXI manager, core reset: the reset empties the manager's transaction and timed-out ID tables.
  A response to a transaction from before a core reset that arrives after the release is taken
  for the new transaction with that ID, and a write burst cut short by the reset stays open in
  the interconnect; the SoC must reset or drain its side of the manager port with `rst_core_ni`
  (AXI chapter, manager port; integration chapter). No test. The manager does not check a
  write's strobes against its size and address (the sources comply; no assertion).
- AXI manager: after sixteen transactions to subordinates that never answer (eight entries of
  the timed-out ID table, eight held slots, eight fatal events) no request is accepted until a
  late response arrives or firmware writes the XTAB retire command, which it may do only after
  the SoC has reset the path (a late response after a retire would reach a new transaction with
  the same ID; a simulation assertion flags it).
- Watchdog: watchdog events raised while the core domain is in reset are not delivered as
  interrupts or error events (STATUS and RESET_CAUSE keep them); a stage-2 expiry during a core
  reset raises no new reset request. No reset-domain-crossing tool was run.
- Error management unit: a B_STATUS clear must be a word write (the sequence number's byte
  strobe). A write of a compute register-file injection register accepted in the cycle of the
  flipped write is cleared by the done pulse of the next cycle (firmware re-arms after reading
  armed clear); the EMU's assertion for those arrays accepts a done pulse while armed or in the
  cycle after.
- Compute core: a load or store with a trigger hit sends its load-store request, which W
  discards; a cacheable load may start a line fill (no architectural effect).
- Interrupt controller: meip lags a claim by up to two cycles (a claim in that window returns 0).
- Interrupt controller: an edge source must be held high for three `clk_core` cycles, and low as
  long between two pulses (the input is the majority of three synchronized samples); a level seen
  in one sample only is ignored. The minimum-width test drives clean, clock-aligned samples;
  metastable resolution at an input change is not simulated.
- Watchdog: a core reset pulse shorter than one `clk_aon` cycle gives the always-on side only
  two samples, and a synchronizer stage flipped at the same time hides it (the reset request
  stays high and the core half waits for the next core reset). The crossing resets are majority
  outputs driving asynchronous resets: glitch-free only while each majority stays one gate, which
  the flow does not constrain. Always-on disagreements closer together than the voter event's
  crossing round trip (about 8 `clk_aon` and 8 `clk_core` cycles) give one voter event. Each
  crossing leg is one destination cycle longer than before the triplication (kick 15 to 22
  cycles); back-to-back register accesses can take up to one `clk_aon` and two `clk_core`
  cycles more than a single access.
- `idscp_tmr_reg`: its assertion QFollowsNextState fails for an asynchronous reset asserted and
  released between two rising edges (the watchdog bench releases such pulses just after an
  edge).
- Register bus: the shared segment (the control core's shared port, the compute, AXI and debug
  ports, the shared blocks' queues) is not triplicated: an upset there can drop or alter an
  access to the interrupt controller, timer, EMU, status or heartbeat registers, or an AXI or
  debug read of the private segment. The architecture's decision covers the private segment and
  the status block only.
- EMU: in bring-up the voters' bank (bank 1) is shared with the AXI, firewall, watchdog, quiesce
  and AXI-subordinate sources: a voter event that meets a valid record there sets overflow and is
  counted (B_CE_COUNT[1]); their records (uncorrected, fatal or deferred) are never replaced by
  it, but overflow then no longer tells a lost error from a voter event.
- Triplication check (`make elab`): the bring-up run of a unit top synthesizes the top's default
  parameters (server-main), so both configurations give the same counts; the bring-up flop
  counts of the supervision units are not measured.
- Firmware `seu_cc` (the supervision program of the fault-injection and upset tests): the EMU
  is polled only from the supervision loop, which starts with the RC_RUN write about 9,700
  cycles after the boot release (after its own CRC32 and the watchdog's configuration); a second
  event of one bank before then meets the first record and is seen only as overflow and in
  B_CE_COUNT.
- Supervision upset tests: the unit benches force one copy from the falling edge to the rising
  edge (no upset at another point of the cycle); Verilator's `$assertoff` acts on the whole
  design, so the unit benches switch every assertion off for a few cycles around each
  synchronizer flip. In the fault-injection group the cycles of interrupt edges are not
  compared, and the golden run has no EMU record, so a lost record is seen only for the voters'
  own records. The fault-injection netlist is rebuilt by file time only (after a rebase, delete
  `build/seu/top.json`).
- Control-core tests: `cc_redirect`, `cc_replay` and the cycle checks of `cc_directed` compare
  with the reference model (`dv/ref`) only; `cc_replay_random`, `cc_replay_poison` and
  `cc_replay_redirect` compare with Spike as well, in server-main only (their programs start at
  ITCM offset 0x2000, past the bring-up ITCM, because Spike's debug module and boot ROM occupy
  0x0 to 0x1FFF; each program runs the RISC-V GCC and Spike from the simulation). The queue
  states of `cc_redirect` are set by the code; the core's cover properties count every redirect
  source against the fetch queue's state (all 31 bins reached; coverage data, not a pass/fail
  check). A replay is not visible at the core's ports: the tests check its results, stores and
  fetches, and its cost only for isolated errors under ideal responders; they count flagged words
  that reach retired instructions, not replays, so a check-bit error or an unused flipped bit
  would hide a missing replay. The speculative-fetch check applies only where the raw value is
  known (bit-12 flips and the double-bit mask); interrupt handler windows are compared with the
  model only (Spike takes no interrupt). Of 18 planted replay faults (in a copy of the RTL), the
  new tests catch 17; the fetch queue's fix armed in a redirect cycle is not caught (it writes
  only an entry that is written again at its allocation: equivalent by reading, not proved).
  `top_cc_ecc` runs in server-main only.
- D-cache: the fan-out of the RAM address and enable pins (at most 6 pins per net, counted once
  on the synthesized netlist) relies on the `keep_hierarchy` and `keep` attributes being kept;
  no check of the flow counts it.
- Coverage: Verilator's line coverage has one point per statement block of procedural code (an
  always body, an if or case arm); continuous assignments and expressions have no point and
  toggle coverage is not measured, so the line figure says little about `assign` statements.
  The cover property CoverStarvedGrant of the AXI manager's arbiter in the complex is proved
  unreachable (`make formal`, proof `axim_starve`, k-induction in both configurations, under
  assumptions of the control core's fixed IDs, AXI response order per ID and no XTAB retire
  command; pdr did not finish within its time-out, so the proof has no pdr task); with cover
  properties counted per source position its bin is hit by the arbiter's other instances.
- Tests: the top-level tests of the loss-free record clear (`top_emu_seq`) and of the injection
  reach (`top_inject_reach`) run in server-main only; near a full time-out table the AXI
  manager's random phases accept either error cause; the random phases of the context-queue
  bench rarely pass over a ready slot (the directed phase does). In `top_emu_banks` the banks
  with no source software can drive (server-main 2 and 4 to 7, bring-up 1) reach their
  thresholds through count writes only; in `top_seg_fw` the races are few (30 of 33 AXI denials,
  12 of 30 window-blocked writes) and no load fault came from an AXI denial. The firewall event
  of a compute AMO or SC to the ITCM or the private DTCM window is checked at the load-store
  unit's `fw_err_o` (`dc_errors`), not at the EMU in a top-level test; whether a compute write
  past the configured ITCM size (inside the ITCM window) is a firewall event is left open by the
  D-cache chapter (the decode logs one, the bench accepts either). An invalidate-all, a restart
  or a poisoned beat while a D-cache line waits in the line-write register or its MSHR is reached
  only by random traffic (`dc_lwr`, `dc_interleave`); `dc_lwr`'s 8-cycle bound for the waiting
  miss and `dc_interleave`'s bound of 3 cycles after the critical beat are the bench's, since
  the chapter fixes neither latency. A compute firewall store killed at W is counted by
  `top_fw_kill` (each compute hart, a store to the ITCM and to the private window, killed by a
  debug entry from a store trigger with action halt, by an interrupt and by a register-file
  parity stop), `top_fw_kill_amo` and `top_fw_kill_sc` kill an AMOSWAP.W and an SC.W to the
  firewall the same ways, and they and `top_fw_kill_trig` (a store) first by a store trigger
  with action exception (a breakpoint trap at the access, no firewall event). `top_dbg_md`
  halts at a multiply or divide with the software interrupt pending (control core MUL and DIV,
  compute harts DIV) after an execute-trigger halt on it; which trials meet the pattern (halt
  request and pending interrupt while the unit works) its probes find, the delays do not place
  them, and a compute MUL is not tried.
  `top_dbg_gap` runs the 20-cycle halt gap on the programs of `top_dbg` on every hart.
- Tests of the AXI manager port at the top level: the AXI scoreboard pairs each control-core
  data transaction with the control core's retired access (address, direction, size, AxPROT)
  in every run of a test, but not its fetch transactions, so the AxPROT[0] of an external
  control-core fetch (the mode when the block was requested) is not checked there; the pairing
  does not compare the write data (the retire record's store data is compared with the model).
  Its end-of-test checks of the external memory (every byte written over AXI was written by a
  retired store, the final memory equals the model's) run once, after a test's last run, so in
  a test of several runs they cover the last run only.
- Tests of the reset-release ports and the crossings: `top_reset_ports` runs its ITCM and DTCM
  transfers at 4 of the 12 start-edge and release-phase combinations (each waits for the TCM
  init engine); only the AXI subordinate and the APB port are driven from the first edge (the
  AXI manager port owes no response in reset). `top_cc_fence` runs at the top level only (the
  control-core unit bench chooses its tests inside `tb_cc.sv`), with the AXI subordinate, not
  the compute harts, competing for the DTCM. A zero-delay simulation cannot show a reset that
  reaches the copies of a held word at different times; `wdt_xrst` and `wdt_xrst_cells` check
  the words executed and the registers read back.
- Compute pipeline chapter: its W-stage list puts exceptions before debug entry, but W takes
  debug entry first; a store trigger with action halt on a firewall store therefore halts with no
  fault and no firewall event (as the chapter's `lsu_commit` rule and the D-cache chapter say;
  `top_fw_kill` checks it).
- I-cache: the check walk refuses fetches for about 1,030 cycles (server-main) while it runs.
- Mutation check: m14 (the D-cache array's victim mark of a fill in its valid-bit cycle) is
  killed by no test: the line-write register grants fills at least three cycles apart, so no
  fill meets the valid-bit cycle of an earlier one (`dc_victim_pace` reaches the three-cycle
  pacing and checks the victims there; the fault survives it). It was proved equivalent by
  `dv/mutants/eqy/m14.eqy` before the arrays took the write-back tag word and the memory
  self-test collars; on this revision the proof failed on the collars' clock partitions after 46
  minutes (CI rehearsal of this revision's tree), so m14 is the table's one waived survivor
  (equivalent by the reading above, not proved; it runs `dc_victim_pace`).
- Register-bus fabric: a requester switching blocks waits for its earlier responses; the
  request-to-response latency is four cycles.
- Repeated code (the `duplicates` tool on this revision's changes): the recovery unit's CSR
  type `rcv_csr_t` (`idscp_rcv_pkg`) restates the compute CSR file's `csr_ckpt_t`
  (`idscp_cp_pkg`) field for field, tied only by a width check; the new top-level tests of the
  recovery unit and the trace repeat setup and polling sequences of the earlier tests.
- Test code: the bench top of `dv/unit/mut_cc` repeats that of `dv/unit/cc` (68 lines); the
  SEU bench's file list (`dv/seu/tb.f`) repeats `dv/top/tb.f` by hand.
- Tool: Verilator 5.052 drops a write to a dynamic-array element whose index is computed from a
  packed-struct field; the benches index through an integer.
- CI time: `bash .ci/run` on a clean clone (empty HOME, cold compiler cache) of revision
  6fd469d (this revision's RTL and tests), on 8 cores with nothing beside it: `make test elab
  lint` 2,676 s (295 passed, 0 failed, no known-issue result), `make formal mutants` to 3,230 s
  (38 proofs, 35 mutants killed, 1 waived), `make coverage` (lines 99.3 %, branches 98.1 %,
  cover points 282 of 282) to 3,263 s in all. Against the ten-minute aim it is far too slow. Wall-clock
  limits (`BUILD_TIMEOUT`, `TEST_TIMEOUT`, Spike's) fail tests on a machine loaded far beyond its
  cores (seen at loads of 12 to 25). A full `make test` leaves about 8 GB of Verilator objects in
  `build/unit`. The `cc_*` and `cmp_*` tests each build their own model of the same RTL.
- Zba, Zbb, Zbc, Zbs: the coverage covergroups have no bins of the Zb instructions, so `make
  coverage` counts them only through the RTL's lines and branches; `cmp_rand_zb` runs in
  server-main only (its random programs have no trap handler for bring-up's illegal-instruction
  traps). In bring-up the compute pipeline's netlist is not bit-identical to the release's
  (the configuration's new fields, constant there): a Yosys equivalence proof of the bring-up
  pipeline against the release pipeline with only the fields added was run by hand (23,203
  points proved), not by a make target.
- AXI exclusives: `top_excl_timeout` checks the response time-outs of exclusive reads and
  writes (LR cause 5, SC and AMO cause 7, the AXI record with cause 3, the hart's ID in the
  timed-out ID table until retired), `top_excl_device` a device segment (AxCACHE 0000 on both
  accesses, SCs failed by competing writes and retried), `top_excl_dtcm_sc` an SC to the DTCM
  after an SC to an exclusive segment (fails without writing), `top_excl_sba` debug system-bus
  traffic beside the four harts' sequences. `top_excl_amo_restart` places its restart between
  an AMO's exclusive read and the read's answer (the AXI memory holds the answer): no write
  follows; a restart between the answer and the write's issue, a few cycles, is not placed. An
  SC or AMO write already sent when its hart restarts may still be performed by the subordinate
  (the D-cache chapter allows it; `top_excl_restart_mt` accepts at most one per restart and saw
  two in one run of three restarts). The line invalidation before an exclusive read also runs
  for exclusive-capable segments that are not cacheable (about 6 cycles). Software must not
  change a segment's device attribute between an LR and its SC (the two accesses would carry
  different AxCACHE); no hardware check. In bring-up the D-cache's generic netlist has 3 more
  gates than the release's (counted by hand with Yosys; not traced, no equivalence check).
- Instruction trace: a loop with no branch and no indirect jump gives no packets, so its
  iteration count cannot be reconstructed (a property of E-Trace branch trace; the control
  core's WFI idle loop is one); a trace that starts inside a loop of identical iterations does
  not tell its first iteration (trace chapter, Limits; the tests place it by the enabling
  write's access cycle; in wrap mode the first segment starts at a later sync and could be
  placed at the wrong iteration, which no test reaches). The last instruction before a halt is
  reported only when the hart retires again or tracing is disabled. `top_trace_drop`
  overloads the funnel through a slow AXI sink (40,120 drops) and `top_trace_ram_drop` the
  trace RAM sink (four harts in chains of predicted indirect jumps, 9,920 drops; the decoder
  starts again after every trace_lost packet); the latter checks the frames' timestamps
  against the timer (strictly increasing, inside the traced interval, each start packet's
  between its record's retire cycle plus five cycles and the next record's plus the FIFO and
  funnel wait); the other tests check only their order. In bring-up (no trace unit) the
  generic netlist has 7 more multiplexer cells than the release's, from the eighth memory-port
  source and the wider trigger configuration (counted by hand with Yosys): a disabled feature
  leaves a few cells.
- Performance monitors: mip.LCOFIP is read-only, the OR of the counters' overflow bits (the
  Sscofpmf extension lets software write it; here software clears the overflow bits instead, so
  that no overflow is lost: compute pipeline chapter, section Overflow). The counters and event
  taps were synthesized and timed before placement only as parts of `idscp_cc_core` and
  `idscp_cp_top` (synthesis table) and in the complex's synthesis (at this revision no
  endpoint under 330 ps is in a counter). In bring-up (no performance monitors) a whole-design Yosys synthesis, run by
  hand, gives the same flops and 43 more gates than before the feature (565,019 against
  564,976; not traced): a disabled feature leaves a few cells. The retire scoreboard compares
  minstret with Spike after adding Spike's five boot-ROM records per hart. No test expects a
  positive MSHR-full count (the chapter guarantees none for a given program); the counts that
  depend on timing are bounded from both sides, not exact (test plan, Performance monitors).
- Memory self-test, tests (`top_mbist_*`, server-main; `top_mbist_off`, bring-up): written from
  the memory self-test chapter; the expected results come from the tests' own model of the
  algorithms (`dv/unit/top_mbist_common/idscp_mbist_model.sv`), itself checked against ten cases
  worked out by hand. Faults are planted only in the behavioural arrays of the RAM wrappers (the
  builds have no ASAP7 macro models): a stuck cell is rewritten with its value 0.1 ns after every
  clock edge (Verilator 5.052 forces no array element at a variable index), a coupling fault
  samples its aggressor once a cycle; the spare rows, the collars' registers and the controller
  are never faulted. The element order and the backgrounds are seen only through the first
  failing reads of the planted faults (no probe of a collar's operation stream, whose signals
  the chapter does not name), so an error in a word no fault touches is found only by the
  back-door checks (every tested word zero after a run, untested arrays unchanged). The busy
  time is found by polling MBIST_STATUS through the APB port, to within a window of about six
  cycles (2 cycles of tolerance, 4 for the strap). Not tested: an I-cache lookup refused and a
  D-cache fill cancelled by a run (no hart can run during one: a debug start needs the boot
  hold, and the strap holds the control core), a debug read of the trace data register
  during a run, the 0x0021_7000 hole. The tests and the model take the chapter's word for every
  timing; a design that agrees with a misreading of the chapter shared by test and designer
  would pass. Two faults planted in a scratch copy of the RTL were caught: the controller's
  element 3 run ascending (`top_mbist_fault`: the D-cache tag coupling reported at element 9
  instead of 3, and an extra failing read of the I-cache data coupling) and a REMAP write that
  does not load the spare with zero (`top_mbist_remap`: the spare kept its old words when the
  remap moved away and back). Run at this revision (`make test TESTS="top_mbist_strap
  top_mbist_strap_nohold top_mbist_fence"`, then the other seven and `top_mbist`): every test
  passes; the measured busy times contain the
  chapter's 163,849, 81,929 and 245,769 cycles.
- Clock gating, tests: the random streams of `top_cg_rand` alone never have four fills in flight
  at once, so the fill-buffer gate of MSHR entry 3 (the lowest free entry is allocated) opens
  there only through the test's D-cache invalidations and slow-memory windows, 11 times in the
  two runs with seed 1: a change of the design's timing can leave it closed and fail `cg_cover`
  without a fault (`top_cg_fb` opens every entry with a miss on every hart at once, with its
  wake-up and life checks). The architectural wake-up figures of `top_cg_hart` (run bit
  to the first record at most 6 cycles, WFI line rise to the trap record 2 to 9, trap record to
  the handler's first record at most 7) are bounds composed from the chapters' stage figures,
  which state no single figure for a WFI wake-up: measured 4 (5 behind a held TCM load), 8 and 7,
  so one added cycle would pass. The divide's record latency (at most 24 cycles after the start)
  is checked only with the other harts asleep (another hart's TCM load held in W delays an
  injected completion by a cycle: 25 measured). Not tested: a WFI with a return-stack update
  still in flight, the recovery unit's restore term of the register-file enable, a divide killed
  by a flush under the gate. The probes' include file (module items in a generate block) is not
  parsed by Verible, so `make lint` does not check its format. In bring-up (no gate) `top_cg_hart`,
  `top_cg_div`, `top_cg_dm` and `top_cg_rand` run only their architectural and functional parts.
- Not built: of the next release's features, packed SIMD; of its second set, none. Built in
  this revision (server-main only): Zba, Zbb, Zbc and Zbs, AXI exclusives, the instruction
  trace encoder, the hardware performance monitors, the recovery unit with checkpoint and
  rollback, the write-back D-cache, the memory built-in self-test with the TCM row remap, the
  architectural clock gating and the redundant-thread mode of hart pairs. Packed SIMD needs an
  instruction-set simulator with the P extension draft for its commit-log comparison: the Spike
  of the PyPI package `spike` that the tests use (0.0.5.dev20) has none: it takes the letter P in its ISA
  string but decodes no P instruction (ADD8, encoding 0x48B50577, traps as illegal; checked by
  hand), and it rejects the subset name Zpn.
- Write-back D-cache: a store of a write-back segment whose W stage finds no free MSHR (or a
  parked load waiting for one) is not allocated: it is written around as a partial line write
  (a 4-beat burst with the store's strobes through the eviction buffer), and the line is not
  cached (D-cache chapter, Known limitations).
- Write-back D-cache and AXI exclusives: the line of an exclusive sequence in progress is kept out
  of the cache, also between an LR and its SC and for as long as a reservation stays valid: its
  load misses are uncached reads and its stores partial line writes. An SC's or AMO's exclusive
  write whose slot a restart cancelled keeps its line out until the write is acknowledged; one
  never acknowledged (a subordinate that never answers, with TIMEOUT 0) also holds the hart's
  next LR or AMO before its line invalidation (D-cache chapter, Known limitations).
- Write-back D-cache, review findings not mended: a debugger that sets the scrubber's enable
  during a debug-port memory self-test lets scrubber lookups reach the fenced arrays (the
  arrays' assertion `a_no_access_bist` would fire), and the fence clears dirty bits without a
  write-back (harmless while a self-test needs the boot hold, before any hart ran); the
  eviction buffer's corrected and uncorrected events share one address and syndrome. Paths to
  time first (none synthesized): the G-stage SECDED decode through the retry and eviction push
  into the MSHRs' and line-write register's stale compares; the G-stage decode through the
  update grant into the write register's injection masks; the scrubber's eight decoders and
  eight encoders in one stage; the eviction buffer's request multiplexer through the AXI
  manager's same-ID compare (its memory request is a multiplexer after flops, not flops as the
  chapter says). Several internal names of the D-cache (`lq_*`, `mt_*`, `vd_*`, `wbw_q`,
  `bq_*`, `so_*`) need the chapter to be read.
- Write-back D-cache: a write-back whose AXI response timed out leaves its ID blocked in the AXI
  manager's timed-out ID table, and the next write-back from the same eviction buffer entry (the
  same ID: hart 0, epoch 0, the entry index) then waits at the D-cache's memory port with the
  fills behind it until the late response arrives or firmware retires the table (D-cache
  chapter, Known limitations).
- Write-back D-cache: in the complex's synthesis at 64e99a4 (synthesis table) none of the 20
  worst endpoints (386.85 to 394.12 ps) is in the D-cache; the redundant-thread path passes through its W stage; the bring-up
  netlist's seven generic gates more than before the feature were counted before the feature's
  last corrections and not traced. The fault-injection generator counts the scrubber's checks
  and the rows pushed into the eviction buffer as checks of the D-cache arrays, but no sample
  reaches them: the fault-injection programs use no write-back segment and leave the scrubber
  off.
- Write-back D-cache tests: the D-cache bench takes the acknowledge of a write-back store from
  the store buffer's state (no unacknowledged entry of the store's hart and doubleword), not
  from a model of its own; `rb_status` injects no upset into the status block's clean-all,
  flush-all and scrubber registers (their triplication is checked by `make elab` only).
