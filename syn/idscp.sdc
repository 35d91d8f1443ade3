# Timing constraints of idscp_top (both configurations). Times in picoseconds (ASAP7 libraries).
# clk_core 400 MHz, clk_aon 100 MHz, asynchronous to each other: every crossing goes through the
# common synchronizer and handshake cells, so the two clock groups are not timed against each
# other. Inputs and outputs are constrained at 30 % of their clock period relative to the clock.
set core_period 2500
set aon_period 10000
set io_fraction 0.3

create_clock -name clk_core -period $core_period [get_ports clk_core_i]
create_clock -name clk_aon -period $aon_period [get_ports clk_aon_i]
set_clock_groups -asynchronous -group {clk_core} -group {clk_aon}

# Ports that are clocks, resets, straps, test enable or asynchronous interrupt inputs are
# excluded from the synchronous input set.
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

set core_inputs [idscp_filter_ports [all_inputs] \
    {clk_core_i clk_aon_i rst_core_ni rst_aon_ni test_en_i boot_addr_i* boot_hold_i irq_i*}]
set_input_delay [expr {$core_period * $io_fraction}] -clock clk_core $core_inputs
set core_outputs [idscp_filter_ports [all_outputs] {wdt_reset_req_o}]
set_output_delay [expr {$core_period * $io_fraction}] -clock clk_core $core_outputs
set_output_delay [expr {$aon_period * $io_fraction}] -clock clk_aon [get_ports wdt_reset_req_o]

# Resets are asserted asynchronously and released through idscp_reset_sync; they are timed to
# the first synchronizer flop only. Straps and test enable are static in functional mode.
# Interrupt inputs are asynchronous and enter through two-flop synchronizers.
set_input_delay 0 -clock clk_core [get_ports {rst_core_ni boot_addr_i* boot_hold_i test_en_i}]
set_input_delay 0 -clock clk_aon [get_ports rst_aon_ni]
set_false_path -from [get_ports {boot_addr_i* boot_hold_i test_en_i irq_i*}]
