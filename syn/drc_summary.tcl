# Layout geometry for syn/drc_summary.py: die, macros and their pin rows, ports, cell area per tile, power grid
read_db $::env(NVP_DB)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(NVP_LAYOUT) w]

proc um {value} {
  return [format %.3f [expr {double($value) / $::dbu}]]
}

proc box {rect} {
  return "[um [$rect xMin]] [um [$rect yMin]] [um [$rect xMax]] [um [$rect yMax]]"
}

foreach layer [[ord::get_db_tech] getLayers] {
  puts $out "layer [$layer getName] [$layer getNumber]"
}
puts $out "die [box [$block getDieArea]]"
puts $out "core [box [$block getCoreArea]]"

# macros, each with the box around its connected signal pins
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pins {}
  set count 0
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL" || [$iterm getNet] eq "NULL"} {
      continue
    }
    set rect [$iterm getBBox]
    if {$pins eq {}} {
      set pins [list [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]]
    } else {
      lassign $pins x0 y0 x1 y1
      set pins [list [expr {min($x0, [$rect xMin])}] [expr {min($y0, [$rect yMin])}] \
        [expr {max($x1, [$rect xMax])}] [expr {max($y1, [$rect yMax])}]]
    }
    incr count
  }
  if {$pins eq {}} {
    puts $out "macro [$inst getName] [$inst getOrient] [box [$inst getBBox]] 0"
  } else {
    lassign $pins x0 y0 x1 y1
    puts $out "macro [$inst getName] [$inst getOrient] [box [$inst getBBox]] $count\
      [um $x0] [um $y0] [um $x1] [um $y1]"
  }
}

foreach bterm [$block getBTerms] {
  if {[[$bterm getNet] getSigType] ni {POWER GROUND}} {
    puts $out "port [$bterm getName] [box [$bterm getBBox]]"
  }
}

# Standard cell area per 50 um tile, without fill, decap and tap cells
set tile [expr {50 * $dbu}]
puts $out "tile 50"
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[$master isBlock] || [string match sg13g2_fill_* $name] || [string match sg13g2_decap_* $name] ||
      [string match *tap* $name]} {
    continue
  }
  set rect [$inst getBBox]
  set key "[expr {([$rect xMin] + [$rect xMax]) / 2 / $tile}] [expr {([$rect yMin] + [$rect yMax]) / 2 / $tile}]"
  dict incr cells $key [expr {[$master getWidth] * [$master getHeight]}]
}
if {[info exists cells]} {
  dict for {key area} $cells {
    puts $out "cells $key [format %.1f [expr {double($area) / $dbu / $dbu}]]"
  }
}

# Power grid shapes: a wire with its layer, a via with its bottom and top layers
foreach net [$block getNets] {
  if {![$net isSpecial]} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      set shape [string tolower [$sbox getWireShapeType]]
      if {[$sbox isVia]} {
        set via [$sbox getTechVia]
        if {$via eq "NULL"} {
          set via [$sbox getBlockVia]
        }
        puts $out "via [[$via getBottomLayer] getName] [[$via getTopLayer] getName] [box $sbox]"
      } else {
        puts $out "wire $shape [[$sbox getTechLayer] getName] [box $sbox]"
      }
    }
  }
}
close $out
