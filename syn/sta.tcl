# Timing of the synthesized netlist (1_synth.odb of the OpenROAD flow) at the clocks of its
# constraints, run by make synth through the flow's "run" target (flow environment, both corners
# of syn/config.mk). Writes $IDSCP_REPORT: cell count and area, clocks, setup checks, WNS/TNS,
# worst register-to-register paths, the worst 20 paths (summary and full) and the worst paths as
# startpoint -> endpoint with the hierarchy they cross. Before placement: ideal clocks, no wire
# parasitics, no recovery/removal checks. Exits 1 when a register is not clocked, when a register
# or macro data pin is unconstrained although registers drive it (a clock that does not reach its
# registers) or when no register-to-register path is timed. A data pin that only constants or
# inputs with a false path drive is listed, not failed; so is the first flop of a synchronizer,
# whose input comes from the other, asynchronous clock domain (a false path of syn/idscp.sdc).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the reset trees are unbuffered (one driver for thousands of asynchronous
# set/reset pins), so recovery and removal checks are measured once for the record and then left
# out: every other figure is of data paths.
set async_paths {}
catch {
  set async_paths [find_timing_paths -path_delay max -path_group asynchronous \
    -group_path_count 1]
}
set async_slack "none"
if {[llength $async_paths]} {
  set async_slack [format %.2f [get_property [lindex $async_paths 0] slack]]
}
set sta_recovery_removal_checks_enabled 0

set rpt $::env(IDSCP_REPORT)
file mkdir [file dirname $rpt]
close [open $rpt w]

proc rpt_puts {text} {
  set fh [open $::rpt a]
  puts $fh $text
  close $fh
}

proc rpt_cmd {title cmd} {
  rpt_puts "\n==== $title"
  sta::redirect_string_begin
  set rc [catch {uplevel 1 $cmd} err]
  set text [sta::redirect_string_end]
  rpt_puts [string trimright $text]
  if {$rc} {
    error $err
  }
}

# Hierarchical instances a path crosses, in order (top-level cells as "(top)").
proc path_hierarchy {path_end} {
  set hier {}
  foreach point [get_property $path_end points] {
    set name [get_full_name [get_property $point pin]]
    set idx [string last / $name]
    set inst [string range $name 0 [expr {$idx - 1}]]
    set idx [string last / $inst]
    set scope [expr {$idx < 0 ? "(top)" : [string range $inst 0 [expr {$idx - 1}]]}]
    if {[lindex $hier end] ne $scope} {
      lappend hier $scope
    }
  }
  return [join $hier " > "]
}

# Cells and area from the database (standard cells and macros apart).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set macro_cells 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_cells
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}

# Registers (flops, latches and macros with timing checks) and their clocks.
set clocks [all_clocks]
set registers [all_registers -cells]
set clocked {}
set per_clock {}
foreach clk $clocks {
  set cells [all_registers -cells -clock $clk]
  lappend per_clock "[get_name $clk] [llength $cells]"
  foreach cell $cells {
    dict set clocked [get_full_name $cell] 1
  }
}
set unclocked {}
foreach cell $registers {
  if {![dict exists $clocked [get_full_name $cell]]} {
    lappend unclocked [get_full_name $cell]
  }
}

# Register data pins without a required time: driven by registers (a fault) or only by
# constants and untimed inputs (listed). A pin that only tie cells drive is its own and only
# fan-in startpoint.
set data_pins [all_registers -data_pins]
set untimed_regs {}
set untimed_other {}
set sync_inputs {}
set untimed_async 0
set failing 0
foreach pin $data_pins {
  # Asynchronous set and reset pins of the ASAP7 flops (recovery and removal not timed here).
  if {[lsearch -exact {SETN RESETN} [get_property $pin lib_pin_name]] >= 0} {
    incr untimed_async
    continue
  }
  set slack [get_property $pin slack_max]
  if {$slack < 0} {
    incr failing
  }
  if {$slack < 1e29} {
    continue
  }
  # The first flop of a common synchronizer (idscp_sync meta_q, also inside the handshake
  # cells) takes a signal of the other, asynchronous clock domain: the constraints leave that
  # path untimed on purpose (a false path). Listed, not failed.
  if {[string match "*meta_q*" [get_full_name $pin]]} {
    lappend sync_inputs [get_full_name $pin]
    continue
  }
  set from_regs 0
  foreach start [get_fanin -to $pin -startpoints_only -flat] {
    if {[get_property $start is_port] || [get_full_name $start] eq [get_full_name $pin]} {
      continue
    }
    if {![string match TIE* [get_property [get_cells -of_objects $start] ref_name]]} {
      set from_regs 1
    }
  }
  if {$from_regs} {
    lappend untimed_regs [get_full_name $pin]
  } else {
    lappend untimed_other [get_full_name $pin]
  }
}

set untimed_outputs {}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {$slack < 0} {
    incr failing
  }
  if {$slack > 1e29} {
    lappend untimed_outputs [get_full_name $port]
  }
}

with_output_to_variable wns_text {report_wns -max}
with_output_to_variable tns_text {report_tns -max}
with_output_to_variable ws_text {report_worst_slack -max}
set r2r [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1 -sort_by_slack]
set r2r_slack "none"
if {[llength $r2r]} {
  set r2r_slack [format %.2f [get_property [lindex $r2r 0] slack]]
}

rpt_puts "==== summary: $::env(DESIGN_NAME) after synthesis, ASAP7, corners $::env(CORNERS)"
set clock_list [lmap clk $clocks {format {%s %.0f ps} [get_name $clk] [get_property $clk period]}]
rpt_puts "clocks: [join $clock_list {, }]"
rpt_puts "cells: [expr {$std_cells + $macro_cells}]\
 ($std_cells standard cells, $macro_cells macros)"
rpt_puts [format "area: %.1f um^2 (standard cells %.1f, macros %.1f)" \
  [expr {$std_area + $macro_area}] $std_area $macro_area]
rpt_puts "registers: [llength $registers] ([join $per_clock {, }]),\
 not clocked: [llength $unclocked]"
rpt_puts "register data pins: [expr {[llength $data_pins] - $untimed_async}], unconstrained with\
 register fan-in: [llength $untimed_regs], driven by constants or untimed inputs only:\
 [llength $untimed_other], synchronizer inputs of clock-domain crossings: [llength $sync_inputs]"
rpt_puts "asynchronous set/reset pins: $untimed_async (recovery/removal worst slack before\
 buffering: $async_slack, not in the figures below)"
rpt_puts "unconstrained outputs: [llength $untimed_outputs]"
rpt_puts "setup [string trim $wns_text]"
rpt_puts "setup [string trim $tns_text]"
rpt_puts "setup [string trim $ws_text]"
rpt_puts "setup worst register-to-register slack: $r2r_slack"
rpt_puts "setup failing endpoints (register data pins and outputs): $failing"

rpt_puts "\n==== worst paths (startpoint -> endpoint, slack ps, hierarchy crossed)"
foreach path_end [find_timing_paths -path_delay max -group_path_count 20 -sort_by_slack] {
  rpt_puts [format "%8.2f  %s -> %s" [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
  rpt_puts "          via [path_hierarchy $path_end]"
}

# Failing endpoints grouped by the hierarchy of their worst path's startpoint and endpoint (two
# instance levels each; the flattened netlist separates levels with "." or "/").
proc hier_group {name} {
  set parts [lrange [split $name /.] 0 end-1]
  if {[llength $parts] < 2} {
    return "(top)"
  }
  return [join [lrange $parts 0 1] .]
}
set groups {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0] {
  set key "[hier_group [get_full_name [get_property $path_end startpoint]]] ->\
 [hier_group [get_full_name [get_property $path_end endpoint]]]"
  set slack [get_property $path_end slack]
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] count worst
    dict set groups $key [list [expr {$count + 1}] [expr {min($worst, $slack)}]]
  } else {
    dict set groups $key [list 1 $slack]
  }
}
rpt_puts "\n==== failing endpoints by startpoint -> endpoint hierarchy (count, worst slack ps)"
foreach key [lsort [dict keys $groups]] {
  lassign [dict get $groups $key] count worst
  rpt_puts [format "%6d %9.2f  %s" $count $worst $key]
}

foreach {title names} [list "registers not clocked" $unclocked \
    "unconstrained register data pins with register fan-in" $untimed_regs \
    "register data pins driven by constants or untimed inputs only" $untimed_other \
    "synchronizer inputs of clock-domain crossings (false paths)" $sync_inputs \
    "unconstrained outputs" $untimed_outputs] {
  if {[llength $names]} {
    rpt_puts "\n==== $title"
    rpt_puts [join $names "\n"]
  }
}

rpt_cmd "report_clock_properties" {report_clock_properties}
rpt_cmd "check_setup -verbose" {check_setup -verbose}
rpt_cmd "report_wns / report_tns" {report_wns -max; report_tns -max}
rpt_cmd "worst 3 register-to-register paths (slow corner WC)" {
  report_checks -path_delay max -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -group_path_count 3 -scenes WC -fields {fanout}
}
rpt_cmd "worst 20 paths per path group (summary)" {
  report_checks -path_delay max -group_path_count 20 -format summary
}
rpt_cmd "worst 20 paths per path group (slow corner WC)" {
  report_checks -path_delay max -group_path_count 20 -scenes WC -fields {fanout}
}

set faults {}
if {![llength $clocks]} {
  lappend faults "no clock"
}
if {[llength $unclocked]} {
  lappend faults "[llength $unclocked] registers not clocked"
}
if {[llength $untimed_regs]} {
  lappend faults "[llength $untimed_regs] unconstrained register data pins"
}
if {![llength $r2r]} {
  lappend faults "no register-to-register path timed"
}
if {[llength $faults]} {
  rpt_puts "\nstatus: FAILED ([join $faults {, }])"
  puts "sta: $::env(DESIGN_NAME): [join $faults {, }]"
  exit 1
}
rpt_puts "\nstatus: timed"
