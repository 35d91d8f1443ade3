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
``idscp_pkg::mem_src_e``. The manager drives RREADY and BREADY high at all times.

Boot flow
=========

1. The SoC holds ``rst_core_ni`` and ``rst_aon_ni`` low, sets the straps, and releases the resets.
2. The TCM init engine writes every TCM word with valid check bits; TCM accesses wait until it is
   done (a few thousand cycles: one word per cycle per RAM).
3. With ``boot_hold_i`` = 1 the SoC loads the ITCM and DTCM through the AXI subordinate and writes
   BOOT_CTRL.release (``0x0022_0000`` bit 0). With ``boot_hold_i`` = 0 the control core starts at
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

``syn/`` holds the SDC. The two clocks are declared asynchronous (``set_clock_groups
-asynchronous``). Inputs and outputs have delays relative to their clock (30 % of the period);
straps and ``test_en_i`` are static and constrained as false paths; ``irq_i`` is asynchronous and
enters through synchronizers (false path to the first flop).

Synthesis and layout
====================

``make synth [SYNTH_TOP=<top>]`` (``syn/synth.mk``) runs the synthesis of the OpenROAD flow on
ASAP7 (``syn/config.mk``) for one top of ``lint/tops.txt`` in its default configuration
(server-main) and times the netlist before placement (``syn/sta.tcl``; report
``build/syn/<top>/report.txt``). ``make pnr`` (``syn/pnr.mk``) lays out the bring-up
configuration with the stock flow at both corners and checks each routed design
(``syn/pnr_check.tcl``). One constraint file (``syn/idscp.sdc``) serves every top.

The bring-up complex is laid out part by part, each part a module of the design with its ports
constrained at 30 % of the clock period, and the parts hold every module of ``idscp_top``: the
control core (``idscp_cc_core``), the TCM subsystem (``idscp_tcm_top``) and the merge of its
external port (``idscp_tcm_port_mux``, three requesters), the periphery (``idscp_periph``), the
AXI manager (``idscp_axim_top``) and subordinate (``idscp_axis_top``), the debug module
(``idscp_dm_top``), the reset synchronizer (``idscp_reset_sync``, one layout for both
instances), and the compute core (about 115,000 cells after synthesis, too large for one layout
run) as its three units:

* ``idscp_cmp_fetch`` (``rtl/top``): the front end (``idscp_fe_top``) and the I-cache
  (``idscp_ic_top``) with the ITCM fetch port and the I-cache refill port;
* ``idscp_cp_top``: the pipeline with the per-hart register files;
* ``idscp_dc_top``: the load-store unit with the store buffer and the D-cache.

``idscp_cmp_core`` instantiates these three and adds only the per-hart epoch and restart fan-out
of the run controller's control words. Paths between the parts are timed in each part's layout
against the 30 % input or output budget of its side, not end to end. The FENCE.I invalidate
request of the load-store unit passes the fetch unit without a register (its OR with the control
register's command, back as the I-cache's busy flag). The top level's own cells between the
parts, in no part: the OR of the boot-hold strap into the control core's fetch enable and the
per-hart OR of the two reservation clears.

``make pnr-synth.<top>`` runs only the synthesis step of ``make pnr`` for one top (bring-up,
the same flow folder) and times its netlist before placement
(``build/pnr/<top>/synth_report.txt``).
