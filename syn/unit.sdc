# Generic timing constraints of a unit top (clock clk_i, reset rst_ni). Times in picoseconds
# (ASAP7 libraries). clk_core 400 MHz; inputs and outputs are constrained at 30 % of the period
# relative to the clock, as at the complex's boundary. The reset is asserted asynchronously and
# released synchronously upstream, so it is not timed here.
set core_period 2500
set io_fraction 0.3

create_clock -name clk_core -period $core_period [get_ports clk_i]

set unit_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk_i rst_ni} [get_full_name $port]] < 0} {
    lappend unit_inputs $port
  }
}
set_input_delay [expr {$core_period * $io_fraction}] -clock clk_core $unit_inputs
set_output_delay [expr {$core_period * $io_fraction}] -clock clk_core [all_outputs]

set_input_delay 0 -clock clk_core [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
