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
set glue [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {$unit eq "top"} {
    dict set glue $name 1
  }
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

# Paths between units
# A hop is a step into a unit from a cell outside it, each a route of its own
# after placement. A gain buffer that repair_design put at the top level goes
# with the unit whose net it buffers. Logic of the top level itself belongs to
# no unit, so a step into it is no hop, and the step out of it into a unit is.
set buffers [dict create]
proc owner {instance} {
  set name [get_full_name $instance]
  set unit [unit_of $name]
  if {$unit ne "top" || [dict exists $::glue $name]} {
    return $unit
  }
  if {![dict exists $::buffers $name]} {
    set driver ""
    set inputs [get_pins -quiet -of_objects $instance -filter "direction == input"]
    if {[llength $inputs] == 1 && [set net [[lindex $inputs 0] net]] ne "NULL"} {
      set driver [lindex [sta::net_driver_pins $net] 0]
    }
    dict set ::buffers $name [expr {$driver eq "" || [$driver is_top_level_port] ? "top" : [owner [$driver instance]]}]
  }
  return [dict get $::buffers $name]
}

# Net steps that carry the allowance show up as net delays of at least that
# much, because the netlist has no wires.
proc walk {path_end from to} {
  set instances {}
  set through {}
  set last ""
  set hops 0
  set charged 0
  foreach point [get_property $path_end points] {
    set instance [[get_property $point pin] instance]
    set arrival [get_property $point arrival]
    if {[get_full_name $instance] ne [lindex $instances end]} {
      set unit [owner $instance]
      if {$last ne "" && $unit ne "top" && $unit ne $last} {
        incr hops
      }
      if {$last ne "" && $arrival - $previous > $::allowance - 0.001} {
        incr charged
      }
      if {$unit ni [list $from $to top] && $unit ni $through} {
        lappend through $unit
      }
      lappend instances [get_full_name $instance]
      set last $unit
    }
    set previous $arrival
  }
  list [llength $instances] $hops $charged $through
}

# One search per launching unit, to the registers of all the others, keeps the
# worst path to every endpoint. The first path into each other unit is then the
# worst of that pair. Paths are filtered per search, so each is reported before
# the next search frees it.
proc report_pairs {kind registers crossings paths} {
  sta::redirect_file_begin $paths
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
      set end [get_full_name [get_property $path_end endpoint]]
      set unit [unit_of $end]
      if {$unit in $seen} {
        continue
      }
      lappend seen $unit

      lassign [walk $path_end $from $unit] cells hops charged through
      set slack [expr {[get_property $path_end slack] + $charged * $::allowance}]
      puts $crossings [format "%s %s %s slack %.3f margin %.3f hops %d charged %d cells %d through %s start %s end %s" \
        $kind $from $unit $slack [expr {$slack - $hops * $::allowance}] $hops $charged $cells \
        [expr {[llength $through] ? [join $through ,] : "-"}] \
        [get_full_name [get_property $path_end startpoint]] $end]
      sta::report_path_end $path_end
      incr pairs
    }
  }
  sta::redirect_file_end
  puts $crossings "$kind pairs $pairs"
}

set allowance $::env(NVP_WIRE_ALLOWANCE)
set registers [dict create]
foreach cell [all_registers -edge_triggered] {
  dict lappend registers [unit_of [get_full_name $cell]] $cell
}
dict unset registers top

set crossings [open $report_dir/crossings.rpt w]
puts $crossings [format "allowance %.3f" $allowance]
sta::set_report_path_digits 3
report_pairs worst $registers $crossings $report_dir/crossing_paths.rpt

# The allowance goes on every net step into a unit from a cell of another
# owner as an annotated wire delay. The slack of a path is then its margin, and
# the same search finds the path of least margin for every pair. We set the
# arcs from the driver's edges directly, because set_assigned_delay walks all
# of them again for every load pin, which is far too slow on this design.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set scene [sta::cmd_scene]
set delay [sta::time_ui_sta $allowance]
set steps 0
foreach net [get_nets *] {
  set driver [sta::net_driver_pins $net]
  if {[llength $driver] != 1} {
    continue
  }
  set driver [lindex $driver 0]
  if {[$driver is_top_level_port]} {
    if {[get_full_name $driver] in $clock_ports} {
      continue
    }
    set source top
  } else {
    set source [owner [$driver instance]]
  }
  set edges [[lindex [$driver vertices] 0] out_edge_iterator]
  while {[$edges has_next]} {
    set edge [$edges next]
    set load [$edge to_pin]
    if {![$load is_top_level_port] && [set unit [owner [$load instance]]] ne "top" && $unit ne $source} {
      foreach arc [$edge timing_arcs] {
        sta::set_arc_delay $edge $arc $scene max $delay
      }
      incr steps
    }
  }
  $edges finish
}
puts "allowance on $steps net steps"
report_pairs least $registers $crossings $report_dir/margin_paths.rpt
close $crossings
