# Timing constraints of every top of the flow (the complex in both configurations and each unit),
# used by make synth and make pnr. Times in picoseconds (ASAP7 libraries).
# clk_core 400 MHz on clk_core_i (the complex, the periphery, the watchdog) or clk_i (a unit);
# clk_aon 100 MHz on clk_aon_i where the top has it. The two clocks are asynchronous: every
# crossing goes through the common synchronizer and handshake cells, so the two clock groups are
# not timed against each other. Every other input and output is constrained at 30 % of its clock
# period relative to its clock.
set core_period 2500
set aon_period 10000
set io_fraction 0.3

proc idscp_port_exists {name} {
  return [expr {[llength [get_ports -quiet $name]] > 0}]
}

proc idscp_full_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

# Ports whose name matches none of the patterns.
proc idscp_filter_ports {ports patterns} {
  set kept {}
  foreach port $ports {
    set name [get_full_name $port]
    set excluded 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set excluded 1
      }
    }
    if {!$excluded} {
      lappend kept $port
    }
  }
  return $kept
}

if {[idscp_port_exists clk_core_i]} {
  set core_clock_port clk_core_i
} else {
  set core_clock_port clk_i
}
# Port timing is referenced to virtual clocks (clk_core_io, clk_aon_io) that stand for the clock
# as it arrives at the flops outside the top: their source latency is the budgeted clock
# insertion delay. Before the clock tree is built the real clocks carry the same ideal latency,
# so timing before placement is as with no latency at all; after the clock tree the part's real
# insertion delay replaces the budget, and a port path is timed as it runs between two flops of
# the assembled design (both clocked through an insertion delay), not from a delayed flop to an
# undelayed port. The budget is about the insertion delay of a part's clock tree after
# placement (323 ps at the slow corner in the fetch unit's layout, `make pnr`).
set core_insertion 300
set aon_insertion 300
create_clock -name clk_core -period $core_period [get_ports $core_clock_port]
create_clock -name clk_core_io -period $core_period
set_clock_latency $core_insertion [get_clocks clk_core]
set_clock_latency -source $core_insertion [get_clocks clk_core_io]
set has_aon [idscp_port_exists clk_aon_i]
if {$has_aon} {
  create_clock -name clk_aon -period $aon_period [get_ports clk_aon_i]
  create_clock -name clk_aon_io -period $aon_period
  set_clock_latency $aon_insertion [get_clocks clk_aon]
  set_clock_latency -source $aon_insertion [get_clocks clk_aon_io]
  set_clock_groups -asynchronous -group {clk_core clk_core_io} -group {clk_aon clk_aon_io}
}

# Ports of the always-on domain: its reset and the system reset request (complex:
# wdt_reset_req_o, watchdog: reset_req_o).
set aon_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact {wdt_reset_req_o reset_req_o} [get_full_name $port]] >= 0 && $has_aon} {
    lappend aon_outputs $port
  }
}

# Clocks, resets, straps, test enable and asynchronous interrupt inputs are not synchronous
# data inputs.
set special_inputs {clk_core_i clk_aon_i clk_i rst_core_ni rst_aon_ni rst_ni test_en_i \
    boot_addr_i* boot_hold_i irq_i*}
set core_inputs [idscp_filter_ports [all_inputs] $special_inputs]
set_input_delay [expr {$core_period * $io_fraction}] -clock clk_core_io $core_inputs
set core_outputs [idscp_filter_ports [all_outputs] [idscp_full_names $aon_outputs]]
set_output_delay [expr {$core_period * $io_fraction}] -clock clk_core_io $core_outputs
if {[llength $aon_outputs]} {
  set_output_delay [expr {$aon_period * $io_fraction}] -clock clk_aon_io $aon_outputs
}

# Resets are asserted asynchronously and released through idscp_reset_sync (in the complex) or
# by an upstream synchronizer (a unit): they are timed from the port with no delay, which gives
# the recovery and removal checks of the reset tree once placement has buffered it.
foreach reset {rst_core_ni rst_ni} {
  if {[idscp_port_exists $reset]} {
    set_input_delay 0 -clock clk_core_io [get_ports $reset]
  }
}
if {$has_aon && [idscp_port_exists rst_aon_ni]} {
  set_input_delay 0 -clock clk_aon_io [get_ports rst_aon_ni]
}

# Straps and test enable are static in functional mode (straps are sampled while the complex is
# in reset); interrupt inputs are asynchronous and enter through two-flop synchronizers.
set static_inputs [get_ports -quiet {boot_addr_i* boot_hold_i test_en_i irq_i*}]
if {[llength $static_inputs]} {
  set_input_delay 0 -clock clk_core_io $static_inputs
  set_false_path -from $static_inputs
}

# Budget of the one combinational loop between two layout parts of the compute core: the fetch
# unit's fetch-buffer head (insn_valid_o, insn_o, from flops) runs through the pipeline's
# decode and issue select into the pop (insn_pop_o) that the fetch unit's fetch-buffer flops take
# (insn_pop_i). Assembled, the loop takes about 2,080 ps before placement (about 480 ps to the
# fetch unit's outputs, 1,180 ps through the pipeline, 420 ps from the pop input to the flops),
# so the generic 30 % budgets (1,000 ps through the pipeline) do not fit it. The period is split
# instead along the loop: 600 ps to the fetch unit's outputs, 1,350 ps through the pipeline,
# 550 ps from the pop input. Every other port of both parts keeps the generic budget.
set insn_out_budget 600
set insn_pop_budget 550
set insn_head_ports [get_ports -quiet {insn_valid_i* insn_i*}]
set insn_pop_out [get_ports -quiet {insn_pop_o*}]
if {[llength $insn_head_ports] && [llength $insn_pop_out]} {
  set_input_delay $insn_out_budget -clock clk_core_io $insn_head_ports
  set_output_delay $insn_pop_budget -clock clk_core_io $insn_pop_out
}
set insn_head_out [get_ports -quiet {insn_valid_o* insn_o*}]
set insn_pop_in [get_ports -quiet {insn_pop_i*}]
if {[llength $insn_head_out] && [llength $insn_pop_in]} {
  set_output_delay [expr {$core_period - $insn_out_budget}] -clock clk_core_io $insn_head_out
  set_input_delay [expr {$core_period - $insn_pop_budget}] -clock clk_core_io $insn_pop_in
}
