============
Integration
============

This chapter is for the SoC integrator: the ports of ``idscp_top``, the straps, the boot flow,
clocking and reset, and the timing constraints.

Configuration
=============

``idscp_top`` has one parameter, ``Cfg`` of type ``idscp_cfg_pkg::cfg_t``. Instantiate it with
``idscp_cfg_pkg::CfgServerMain`` or ``idscp_cfg_pkg::CfgBringupMin``. Other values are accepted if
``idscp_cfg_pkg::cfg_check()`` holds; elaboration stops otherwise.

Source files: ``rtl/pkg.f``, ``rtl/common.f``, then the unit lists (``rtl/ctrl_core.f``,
``rtl/cmp_frontend.f``, ``rtl/cmp_pipeline.f``, ``rtl/icache.f``, ``rtl/dcache.f``,
``rtl/tcm.f``, ``rtl/axi.f``, ``rtl/regbus.f``, ``rtl/runctl.f``, ``rtl/emu.f``, ``rtl/ctq.f``,
``rtl/intc.f``, ``rtl/wdt.f``, ``rtl/debug.f``) and ``rtl/top.f``. Paths are
relative to the repository root. Define ``SYNTHESIS`` for synthesis (it removes the simulation
assertions) and ``IDSCP_ASAP7_MACROS`` to map RAM wrappers onto the ASAP7 macros.

Ports
=====

==================== ========= ======== ===========================================================
port group           direction clock    description
==================== ========= ======== ===========================================================
clk_core_i           in        -        400 MHz core clock
rst_core_ni          in        async    core reset, active low (everything but the watchdog's
                                        always-on domain)
clk_aon_i            in        -        100 MHz always-on clock (watchdog)
rst_aon_ni           in        async    always-on reset, active low, power-on only
test_en_i            in        static   scan test: clock gates open, reset synchronizers bypassed
boot_addr_i          in        static   control-core reset vector (strap)
boot_hold_i          in        static   1: the control core waits for BOOT_CTRL.release (strap)
mbist_strap_i        in        static   1: memory self-test of every array after the core reset
                                        (strap; ``Cfg.mbist``, ignored without it)
m_aw/w/b/ar/r        out/in    core     AXI4 manager, 64-bit data, 40-bit address, ID width
                                        ``idscp_pkg::AxiIdW``, RUSER[0] = poison
s_aw/w/b/ar/r        in/out    core     AXI4 subordinate, 32-bit data and address, ID width 4
apb_*                in/out    core     APB4 debug port (12-bit address)
irq_i                in        async    external interrupt sources (synchronized inside; each
                                        level is taken as the majority of three samples, so an
                                        edge source holds a pulse, and the gap before the next
                                        one, for at least three ``clk_core`` cycles)
err_uncorrected_o    out       core     to the SoC error aggregator: uncorrected error recorded
err_fatal_o          out       core     to the SoC error aggregator: fatal error recorded
wdt_reset_req_o      out       aon      watchdog stage-2 expiry: core reset request, held
                                        until the watchdog sees the core domain in reset
cc_retire_o          out       core     control-core retire records (trace, testbench)
cmp_retire_o         out       core     compute-core retire records (trace, testbench)
==================== ========= ======== ===========================================================

AXI channels are a payload struct from ``idscp_axi_pkg`` with separate valid and ready.

Manager AXI ID: ``{source[2:0], hart[2:0], epoch[1:0], tag[1:0]}``; sources are the values of
``idscp_pkg::mem_src_e``: 0 control-core fetch, 1 control-core data, 2 I-cache refill, 3 D-cache
fill and prefetch, 4 store buffer, 5 uncached load, 6 debug system bus, 7 instruction trace
(system-memory sink, with ``Cfg.trace``). The manager drives RREADY and BREADY high at all times, in
reset as well. A core reset empties the manager's transaction tables: a response that arrives in
reset is dropped, one that arrives after the release is taken for a transaction of the same ID,
and a write burst cut short by the reset stays open in the interconnect. The SoC resets or
drains its side of the manager port together with ``rst_core_ni`` (AMBA AXI, A3.1.2).

Boot flow
=========

1. The SoC holds ``rst_core_ni`` and ``rst_aon_ni`` low, sets the straps, and releases the resets.
2. With ``mbist_strap_i`` = 1 (``Cfg.mbist``) the memory self-test runs first on every RAM
   array (March C- and checkerboard, 15 operations per word of the deepest array: 245,769
   cycles, about 614 us at 400 MHz, in server-main); the control core is held and TCM accesses
   wait meanwhile. The results are read by the control core in the private-segment block at
   ``0x0021_8000`` or through the debug port at 0x400 (memory self-test chapter). With the strap
   0 no test runs and the boot takes no longer.
   The TCM init engine then writes every TCM word with valid check bits; TCM accesses wait until
   it is done (a few thousand cycles: one word per cycle per RAM).
3. With ``boot_hold_i`` = 1 the SoC loads the ITCM and DTCM through the AXI subordinate and writes
   BOOT_CTRL.release (``0x0022_0000`` bit 0). It may present the first request at once after the
   release of ``rst_core_ni``: the port holds its readies low until it can take it (reset
   sequence, below). With ``boot_hold_i`` = 0 the control core starts at
   once (boot ROM in external memory at ``boot_addr_i``).
4. The control core starts at ``boot_addr_i``, programs the segment table, the firewall and the
   restart PCs, and starts compute harts by setting their RUN bits. Compute harts are held after
   reset until then.

Structure of the top level
==========================

``idscp_top`` instantiates the control core, the compute core (``idscp_cmp_core``: the fetch
unit ``idscp_cmp_fetch`` with the front end and the I-cache, the pipeline ``idscp_cp_top`` and
the load-store unit with the D-cache ``idscp_dc_top``), the TCM subsystem, the AXI manager and
subordinate, the debug module, and ``idscp_periph``, which holds
the register-bus fabric and the register blocks: run controller, error management unit with the
error-injection registers, context transfer queue, interrupt controller with the timer, watchdog
with the heartbeat block, and the status block. ``idscp_periph`` also assembles the sixteen error
event ports of the error management unit (``idscp_pkg::err_port_e``) and the interrupt lines of
every hart: the control core's external, timer and software interrupts and its local bits
(error management unit, context-transfer done, run-controller event, watchdog time-out per
compute hart), and each compute hart's lines (its target of the interrupt controller, its timer
and software interrupts, the context hand-over and its latched store bus error). A hart's
reservation is cleared by its restart (run controller) or its trap (compute pipeline). The
external TCM master port merges the AXI subordinate's write and read channels and the debug
module's system bus.

Clocks and resets
=================

* ``clk_core_i`` and ``clk_aon_i`` are asynchronous; every crossing inside uses the common
  synchronizer, handshake and reset-synchronizer cells. Only the watchdog's counter, flags and
  reset request run on ``clk_aon_i``; its registers are reached from ``clk_core_i`` through a
  request/acknowledge handshake.
* Each reset is asserted asynchronously and released synchronously to its clock inside the block.
* ``test_en_i`` is static in functional mode (0).

Reset sequence
--------------

* Power-on: the SoC asserts ``rst_aon_ni`` and ``rst_core_ni`` together and releases
  ``rst_aon_ni`` no later than ``rst_core_ni``. ``rst_aon_ni`` is asserted only at power-on; it
  is the only reset of the watchdog's counter, configuration, lock and RESET_CAUSE.
* Core reset: ``rst_core_ni`` alone resets everything except the watchdog's always-on domain,
  which keeps counting with its configuration and lock. The SoC asserts it for its own reasons
  (a software reset) and in answer to ``wdt_reset_req_o``.
* Watchdog reset: a stage-2 expiry raises ``wdt_reset_req_o`` (clk_aon). The SoC answers with
  ``rst_core_ni`` (not ``rst_aon_ni``). The request falls 3 to 4 clk_aon cycles after
  ``rst_core_ni`` falls; the SoC may release ``rst_core_ni`` at any time (a reset pulse of any
  length is seen), usually once the request has fallen. The watchdog counts the reset in
  RESET_CAUSE (stage-2 expiry, the harts that missed their heartbeat, the number of watchdog
  resets).
* Ports after ``rst_core_ni`` rises: let C be the first rising ``clk_core_i`` edge after it. The
  internal reset is released at edge C+1 (two-stage reset synchronizer). The AXI subordinate's
  AWREADY, WREADY and ARREADY and the APB port's PREADY are low until edge C+2, when the port
  gate of each unit opens (AXI and debug chapters). A manager may raise ARVALID, AWVALID and
  WVALID from edge C (AMBA AXI, A3.1.2) and the APB requester may start a transfer at any time:
  each waits for its ready and completes at edge C+3 at the earliest, with its full effect (an
  R beat or B for every accepted AXI request, the register's value for an APB read). BVALID and
  RVALID are low until a request has been accepted. The AXI manager's RREADY and BREADY are 1
  throughout (above); its AWVALID, WVALID and ARVALID are low in reset. ``irq_i`` and the straps
  have no handshake.
* After ``rst_core_ni`` rises the boot flow above runs again (TCM initialisation, BOOT_CTRL).
  Firmware reads RESET_CAUSE and clears it (``idscp_wdt_reset_cause_take()``), then kicks or
  reconfigures the watchdog (a locked configuration stays locked). Watchdog register accesses
  wait for the watchdog's crossing to leave reset, about 14 to 19 clk_core cycles after
  ``rst_core_ni`` rises.
* The crossings between the two domains recover from a reset of either domain alone: no request
  is carried across a reset (watchdog chapter, crossing resets).
* AXI subordinates that never answer: the manager raises a fatal bus-error event when a time-out
  finds its timed-out ID table full (AXI chapter). The SoC resets the path to those
  subordinates; firmware then retires the table (``idscp_axim_xtab_retire()``).

Timing constraints
==================

``syn/idscp.sdc`` constrains every top of the flow: the complex, each unit and each layout part.
``clk_core`` (2500 ps) and ``clk_aon`` (10000 ps) are asynchronous. Port delays refer to virtual
clocks that carry the budgeted clock insertion delay (300 ps). In the layout of a part
(``make pnr``) the flow's clock-tree step sources ``syn/cts_latency.tcl`` after the part's own
clock tree is built: it gives each real clock a source latency of the budget minus the tree's
mean insertion at the part's register clock pins, for setup from the slow corner's insertion
and for hold from the fast corner's, so that the part's flops are clocked at the budget, as a
top-level tree that balances the parts would clock them. At the slow corner the hold check and
at the fast corner the setup check then see the flops off by the difference of the two
insertions.

* Data ports, maximum delays: each layout part of the bring-up configuration takes the budgets
  of its ports from ``syn/idscp_budgets.sdc`` (below), in which the two sides of every path
  between two parts add up to the period. Every other top (the complex towards the SoC, the
  server-main units of ``make synth``) takes the plain default of 30 % of its clock period at
  each input and output; that is no budget between units (the two sides of a path between units
  add up to 1.4 periods; the complex's own synthesis times those paths end to end), except the
  fetch-buffer loop between the fetch unit and the pipeline, split along the loop (600 ps to the
  fetch unit's outputs, 1,350 ps through the pipeline, 550 ps from the pop input).
* Minimum delays 0 at every input and output: a signal between two parts changes no earlier
  than the clock edge at the flops; the driving part guarantees it, the receiving part assumes
  no more.
* Every input but the clocks is driven by a ``BUFx2_ASAP7_75t_R``; every output drives four of
  its input pins.
* Resets: ``rst_core_ni`` and ``rst_aon_ni`` of the complex are asynchronous (false paths:
  their release is taken by ``idscp_reset_sync``). The reset tree between the parts has a
  budget per period of its clock: 250 ps from the clock edge to the synchronizer part's output,
  750 ps for the top level's buffer tree between the parts, so each part's reset port has an
  input delay of 1,000 ps (minimum 0) and the part's own tree the rest of the period (recovery
  and removal of its flops).
* Straps and ``test_en_i`` are static (false paths); ``irq_i`` is asynchronous and enters
  through synchronizers.
* Crossings between the domains (no clock groups): false paths from the other domain into the
  first stage (``meta_q``) of every ``idscp_sync`` and to the asynchronous set/reset pins of
  every ``idscp_reset_sync`` stage; the held word of every ``idscp_cdc_handshake``
  (``u_src_data_q``) bounded to one period of the destination clock without clock latency
  (``set_max_delay -ignore_clock_latency``), its hold check false. Any other path between the
  domains is timed.

Port budgets
------------

``make budgets`` (``syn/pnr.mk``) writes ``syn/idscp_budgets.sdc`` with ``syn/gen_budgets.tcl``
(OpenSTA) from the assembled complex: the top level of
``make synth SYNTH_TOP=idscp_top_bringup_min`` (each layout part kept a module; the connections
between the parts and the top level's own cells) with each part's own netlist of
``make pnr-synth.<part>``, which is what ``make pnr`` lays out (the complex's synthesis flattens the
inside of a part that it keeps by name, so its parts time differently). The file's header names the
revisions of those netlists' sources. The assembled complex is timed at the slow corner; for every
net between two parts (a boundary net) the generator takes the worst arrival A at its driver, the
worst required time of its loads beyond the driving part's boundary (slack S of the paths through
it), and the largest numbers of parts U before and D after it along any path (a part counted once
per crossing). The budget ``B = A + S * U / (U + D)``, from the clock edge at the flops, is the
driver's output delay (``T - B``) and every receiver's input delay (``B``). A path between two parts
gives each side half of its slack; a path through a part from an input to an output (the FENCE.I
invalidate through the fetch unit, the requests through the TCM port merge) gives each of its three
parts a third. A net with no timed path through it (a constant driver, or loads that reach no
capture) takes the floor, a delay of 0 on both sides; nets to the complex's ports keep the complex's
port budgets. The generator then times each part's netlist alone with its budgets and writes the
result into the header. A part whose ports and the file's disagree stops its flow with an error once
its netlist is written: the file is regenerated after a change of a part's ports or timing.

Synthesis and layout
====================

``make synth [SYNTH_TOP=<top>]`` (``syn/synth.mk``) runs the synthesis of the OpenROAD flow on
ASAP7 (``syn/config.mk``) for one top of ``lint/tops.txt`` in its default configuration
(server-main) and times the netlist before placement (``syn/sta.tcl``; report
``build/syn/<top>/report.txt``). ``make pnr`` (``syn/pnr.mk``) lays out the bring-up
configuration with the stock flow at both corners and checks each routed design
(``syn/pnr_check.tcl``). One constraint file (``syn/idscp.sdc``) serves every top.

The bring-up complex is laid out part by part, each part a module of the design with the port
budgets above, and the parts hold every module of ``idscp_top``: the control core
(``idscp_cc_core``), the TCM subsystem (``idscp_tcm_top``) and the merge of its external port
(``idscp_tcm_port_mux``, three requesters), the periphery (``idscp_periph``, over 45,000 cells
after its triplication) as its seven units (``idscp_rb_fabric``, ``idscp_rc_top``,
``idscp_ctq_top``, ``idscp_wdt_top``, ``idscp_emu_top``, ``idscp_intc_top``,
``idscp_rb_status``; its own gates, the ORs of events, interrupts and hart cancels, are in no
part), the AXI manager (``idscp_axim_top``) and subordinate (``idscp_axis_top``), the debug
module (``idscp_dm_top``), the reset synchronizer (``idscp_reset_sync``, one layout for both
instances), and the compute
core (about 115,000 cells after synthesis, too large for one layout run) as its three units:

* ``idscp_cmp_fetch`` (``rtl/top``): the front end (``idscp_fe_top``) and the I-cache
  (``idscp_ic_top``) with the ITCM fetch port and the I-cache refill port;
* ``idscp_cp_top``: the pipeline with the per-hart register files;
* ``idscp_dc_top``: the load-store unit with the store buffer and the D-cache.

``idscp_cmp_core`` instantiates these three and adds only the per-hart epoch and restart fan-out
of the run controller's control words. The FENCE.I invalidate request of the load-store unit
passes the fetch unit without a register (its OR with the control register's command, back as
the I-cache's busy flag). The top level's own cells between the parts, in no part: the OR of
the boot-hold strap into the control core's fetch enable and the per-hart OR of the two
reservation clears.

``make pnr-synth.<top>`` runs only the synthesis step of ``make pnr`` for one top (bring-up,
the same flow folder) and times its netlist before placement
(``build/pnr/<top>/synth_report.txt``).
