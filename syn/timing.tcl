# Slow-corner timing of the synthesized netlist for make synth (openroad)
set report_dir $::env(NVP_REPORT_DIR)

foreach lib $::env(NVP_SLOW_LIBS) {
  read_liberty $lib
}
foreach lef $::env(NVP_LEFS) {
  read_lef $lef
}
read_verilog $::env(NVP_NETLIST)
link_design nvp_top

# leaf cells and macros of each unit, counted before any buffering
set counts [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "top" : [string range $name 0 [expr {$slash - 1}]]}]
  dict incr counts "$unit cells"
  dict incr counts "$unit macros" 0
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} {
    dict incr counts "$unit macros"
  }
}
set units [open $report_dir/units.rpt w]
foreach unit [lsort -unique [lmap key [dict keys $counts] {lindex $key 0}]] {
  puts $units "unit $unit cells [dict get $counts "$unit cells"] macros [dict get $counts "$unit macros"]"
}
close $units

read_sdc $::env(NVP_SDC)

# Synthesis maps each unit on its own and leaves the nets between units
# unbuffered, some with over a thousand loads and slews of 150 ns. Placement
# buffers them anyway, so we buffer them by gain first and time the result.
repair_design -pre_placement -buffer_gain 4.0

set summary [open $report_dir/summary.rpt w]
puts $summary "worst setup slack [format %.3f [sta::worst_slack -max]]"
puts $summary "total negative setup slack [format %.3f [sta::total_negative_slack -max]]"
puts $summary "worst hold slack [format %.3f [sta::worst_slack -min]]"
close $summary

# the ten worst setup paths, one per endpoint
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $report_dir/setup_paths.rpt

# unclocked registers, ports without delays, loops
check_setup -verbose > $report_dir/check_setup.rpt
