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

# The netlist is linked flat, so a cell's unit is the first part of its name.
proc unit_of {name} {
  set slash [string first / $name]
  expr {$slash < 0 ? "top" : [string range $name 0 [expr {$slash - 1}]]}
}

# leaf cells and macros of each unit, counted before any buffering
set counts [dict create]
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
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

# Worst setup path between units
# One search per launching unit, to the registers of all the others, keeps the
# worst path to every endpoint. The first path into each other unit is then the
# worst of that pair. Paths are filtered per search, so each is reported before
# the next search frees it. Glue and gain buffers at the top belong to no unit.
set registers [dict create]
foreach cell [all_registers -edge_triggered] {
  dict lappend registers [unit_of [get_full_name $cell]] $cell
}
dict unset registers top

set crossings [open $report_dir/crossings.rpt w]
sta::set_report_path_digits 3
sta::redirect_file_begin $report_dir/crossing_paths.rpt
set pairs 0
foreach from [lsort [dict keys $registers]] {
  set to {}
  dict for {unit cells} $registers {
    if {$unit ne $from} {
      lappend to {*}$cells
    }
  }
  set path_ends [find_timing_paths -path_delay max -from [dict get $registers $from] -to $to \
    -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  set seen {}
  foreach path_end $path_ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set unit [unit_of $end]
    if {$unit in $seen} {
      continue
    }
    lappend seen $unit

    # A hop is a step from one unit into another, each a route of its own
    # after placement. Steps through the top level do not count.
    set instances {}
    set through {}
    set last $from
    set hops 0
    foreach point [get_property $path_end points] {
      set instance [get_full_name [[get_property $point pin] instance]]
      if {$instance ni $instances} {
        lappend instances $instance
      }
      set other [unit_of $instance]
      if {$other ne "top" && $other ne $last} {
        incr hops
        set last $other
      }
      if {$other ni [list $from $unit top] && $other ni $through} {
        lappend through $other
      }
    }
    puts $crossings [format "crossing %s %s slack %.3f arrival %.3f cells %d hops %d through %s start %s end %s" \
      $from $unit [get_property $path_end slack] [sta::time_sta_ui [$path_end data_arrival_time]] \
      [llength $instances] $hops [expr {[llength $through] ? [join $through ,] : "-"}] $start $end]
    sta::report_path_end $path_end
    incr pairs
  }
}
sta::redirect_file_end
puts $crossings "pairs $pairs"
close $crossings
