# Timing constraints of the watchdog unit top idscp_wdt_top. Times in picoseconds (ASAP7
# libraries). clk_core 400 MHz (register-bus ports, heartbeats, interrupts, events) and clk_aon
# 100 MHz (counter, flags, reset request), asynchronous to each other: every crossing goes
# through the common synchronizer and handshake cells, so the two clock groups are not timed
# against each other. Inputs and outputs are constrained at 30 % of their clock's period.
set core_period 2500
set aon_period 10000
set io_fraction 0.3

create_clock -name clk_core -period $core_period [get_ports clk_core_i]
create_clock -name clk_aon -period $aon_period [get_ports clk_aon_i]
set_clock_groups -asynchronous -group {clk_core} -group {clk_aon}

set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk_core_i clk_aon_i rst_core_ni rst_aon_ni} [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[get_full_name $port] ne "reset_req_o"} {
    lappend core_outputs $port
  }
}
set_input_delay [expr {$core_period * $io_fraction}] -clock clk_core $core_inputs
set_output_delay [expr {$core_period * $io_fraction}] -clock clk_core $core_outputs
set_output_delay [expr {$aon_period * $io_fraction}] -clock clk_aon [get_ports reset_req_o]

# Resets are asserted asynchronously and released synchronously upstream (idscp_reset_sync in
# each domain): not timed here.
set_input_delay 0 -clock clk_core [get_ports rst_core_ni]
set_input_delay 0 -clock clk_aon [get_ports rst_aon_ni]
set_false_path -from [get_ports {rst_core_ni rst_aon_ni}]
