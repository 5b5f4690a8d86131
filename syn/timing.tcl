# Slow-corner timing of a synthesized netlist

set build $::env(MDP_BUILD)
set top $::env(MDP_TOP)
set results $::env(MDP_RESULTS)

# Read the slow corner and the netlist
puts "timing: reading libraries"
foreach lib $::env(MDP_LIBS) {
  read_liberty $lib
}
puts "timing: reading $results/1_2_yosys.v"
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(MDP_ROOT)/syn/mdp_top.sdc

# Leaf cells with their masters
puts "timing: listing cells"
set out [open $build/cells.rpt w]
puts $out "# cells of $top"
foreach cell [get_cells -hierarchical *] {
  set master [get_property $cell ref_name]
  if {![get_property $cell is_hierarchical]} {
    puts $out "[get_full_name $cell] $master"
  }
}
close $out

# Worst slack of every endpoint, by clock
puts "timing: reporting endpoints"
set out $build/endpoints.rpt
file delete $out
foreach clock [get_clocks *] {
  set name [get_name $clock]
  set fh [open $out a]
  puts $fh "clock $name"
  close $fh
  report_checks -path_delay max -path_group $name -group_path_count 1000000 \
    -endpoint_path_count 1 -format end >> $out
}

# Worst paths of each clock
puts "timing: reporting paths"
set out $build/paths.rpt
file delete $out
foreach clock [get_clocks *] {
  set name [get_name $clock]
  report_checks -path_delay max -path_group $name -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout} -format full >> $out
}
report_tns > $build/summary.rpt
report_wns >> $build/summary.rpt
report_worst_slack -max >> $build/summary.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $build/summary.rpt
puts "timing: done"
