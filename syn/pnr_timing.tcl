# Per-clock timing of a routed unit at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics of the final layout
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "Error: no parasitics in $spef"
  exit 1
}
puts "pnr_timing: reading $spef"
read_spef $spef

# Sum the slack of the failing endpoints of one group
proc mdp_figures {corner delay group} {
  set args [list -path_delay $delay -corner $corner -endpoint_path_count 1]
  if {$group != ""} {
    lappend args -path_group $group
  }
  set worst [find_timing_paths {*}$args -group_path_count 1]
  if {[llength $worst] == 0} {
    return "- 0 0"
  }
  # Take the least slack, since without a group each group returns its own worst path
  set wns [get_property [lindex $worst 0] slack]
  foreach path $worst {
    set wns [expr {min($wns, [get_property $path slack])}]
  }
  set tns 0
  set failing [find_timing_paths {*}$args -group_path_count 1000000 -slack_max 0]
  foreach path $failing {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  return [format "%.1f %.1f %d" $wns $tns [llength $failing]]
}

set out [open $::env(MDP_BUILD)/pnr_timing.rpt w]

# Count cells and area from the final database
# Fillers, tap cells and other cells without a signal pin are left out.
puts "pnr_timing: counting cells"
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set microns [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical [$master getName]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area_um2 %.1f" $cell_area]
puts $out [format "macro_area_um2 %.1f" $macro_area]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "core_size_um %.2f %.2f" [expr {double([$core dx]) / $microns}] \
  [expr {double([$core dy]) / $microns}]]

# Count the signal nets that join two or more pins but have no routed wire
puts "pnr_timing: counting unrouted nets"
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

# Setup and hold at both corners
puts $out "# corner check clock wns_ps tns_ps failing_endpoints"
foreach {corner delay check} {WC max setup WC min hold BC max setup BC min hold} {
  puts "pnr_timing: $check at $corner"
  foreach clock [all_clocks] {
    set name [get_name $clock]
    puts $out "$corner $check $name [mdp_figures $corner $delay $name]"
  }
  puts $out "$corner $check (all) [mdp_figures $corner $delay {}]"
}

# Design rule violations over both corners
# The violator report comes first, since it sets up the limit checks that the
# counts read.
report_check_types -max_slew -max_capacitance -max_fanout -violators > $::env(MDP_BUILD)/pnr_drv.rpt
puts $out "drv max_slew [sta::max_slew_violation_count]"
puts $out "drv max_capacitance [sta::max_capacitance_violation_count]"
puts $out "drv max_fanout [sta::max_fanout_violation_count]"
close $out
puts "pnr_timing: done"
