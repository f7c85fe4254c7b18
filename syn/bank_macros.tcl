# RAM banks of nvp_vrf and nvp_tcm in columns of pairs

# Kept in a proc, because the flow sources this file into the scope that
# holds its own halo variables.
proc place_banks {} {
  set block [ord::get_db_block]
  set dbu [$block getDefUnits]
  set core [$block getCoreArea]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr {round($halo_x * $dbu)}]
  set halo_y [expr {round($halo_y * $dbu)}]

  set banks {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend banks [$inst getName]
    }
  }
  set banks [lsort -dictionary $banks]
  set count [llength $banks]
  if {$count == 0 || $count % 2 != 0} {
    error "bank_macros.tcl: expected an even number of banks, found $count"
  }

  set master [[$block findInst [lindex $banks 0]] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set site [[lindex [$block getRows] 0] getSite]
  set row_height [$site getHeight]
  set site_width [$site getWidth]

  # Banks go in back-to-back pairs, the lower one R0 with its pins facing down
  # and the upper one MX with its pins facing up. Every pin row then faces a
  # channel of standard cells, and no bank touches the core edge, so that the
  # unit's ports all reach logic without crossing a bank. We take the fewest
  # columns of pairs that leave every channel room for ten rows of cells
  # between the halos.
  #
  # With NVP_BANK_CHANNEL_ROWS set, the two macros of a pair face each other
  # instead (lower MX, upper R0) across a channel of that many rows between
  # their halos. nvp_tcm uses this, because both macros of a bank take the
  # same address, data and mask nets from the bank's registers, and those
  # then sit in the one channel between the two pin rows. The pairs stand
  # back to back, so the channels between pairs face no pins and need only
  # their halos and two rows.
  set facing [info exists ::env(NVP_BANK_CHANNEL_ROWS)]
  if {$facing} {
    set gap [expr {2 * $halo_y + $::env(NVP_BANK_CHANNEL_ROWS) * $row_height}]
    set gap [expr {$gap + ($row_height - ($height + $gap) % $row_height) % $row_height}]
    set lower_orient MX
    set upper_orient R0
    set min_channel_y [expr {2 * $halo_y + 2 * $row_height}]
  } else {
    set gap [expr {2 * $row_height}]
    set lower_orient R0
    set upper_orient MX
    set min_channel_y [expr {2 * $halo_y + 10 * $row_height}]
  }
  set pair_height [expr {2 * $height + $gap}]
  set pairs [expr {$count / 2}]
  set core_width [expr {[$core xMax] - [$core xMin]}]
  set core_height [expr {[$core yMax] - [$core yMin]}]
  set min_channel_x [expr {2 * $halo_x + 10 * $row_height}]

  # With NVP_BANK_MIDDLE_GAP set (in um), the columns split into a left and a
  # right half that far apart, and the other gaps share what is left of the
  # core width. nvp_tcm uses this, because most of its logic gathers between
  # the two middle columns.
  set split [info exists ::env(NVP_BANK_MIDDLE_GAP)]
  set first_try 1
  if {$split} {
    set middle_gap [expr {round($::env(NVP_BANK_MIDDLE_GAP) * $dbu)}]
    if {$middle_gap < $min_channel_x} {
      error "bank_macros.tcl: NVP_BANK_MIDDLE_GAP is narrower than a channel"
    }
    set first_try 2
  }

  set columns 0
  for {set try $first_try} {$try <= $pairs} {incr try} {
    set per_column [expr {($pairs + $try - 1) / $try}]
    set channel [expr {($core_height - $per_column * $pair_height) / ($per_column + 1)}]
    if {$split} {
      set column_gap [expr {($core_width - $try * $width - $middle_gap) / $try}]
    } else {
      set column_gap [expr {($core_width - $try * $width) / ($try + 1)}]
    }
    if {$column_gap < $min_channel_x} {
      break
    }
    if {$channel >= $min_channel_y} {
      set columns $try
      break
    }
  }
  if {$columns == 0} {
    error "bank_macros.tcl: $count banks do not fit in columns of pairs in this core"
  }
  set left_columns [expr {(($pairs + $per_column - 1) / $per_column + 1) / 2}]

  for {set pair 0} {$pair < $pairs} {incr pair} {
    set column [expr {$pair / $per_column}]
    set slot [expr {$pair % $per_column}]
    set x [expr {[$core xMin] + $column_gap + $column * ($width + $column_gap)}]
    if {$split && $column >= $left_columns} {
      set x [expr {$x + $middle_gap - $column_gap}]
    }
    set x [expr {$x - $x % $site_width}]
    set y [expr {[$core yMin] + $channel + $slot * ($channel + $pair_height)}]
    set y [expr {$y - ($y - [$core yMin]) % $row_height}]
    set upper_y [expr {$y + $height + $gap}]

    place_macro -macro_name [lindex $banks [expr {2 * $pair}]] \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] -orientation $lower_orient
    place_macro -macro_name [lindex $banks [expr {2 * $pair + 1}]] \
      -location [list [expr {double($x) / $dbu}] [expr {double($upper_y) / $dbu}]] -orientation $upper_orient

    # halos, and the gap inside a back-to-back pair
    set left [expr {max($x - $halo_x, [$core xMin])}]
    set right [expr {min($x + $width + $halo_x, [$core xMax])}]
    if {$facing} {
      odb::dbBlockage_create $block $left [expr {$y - $halo_y}] $right [expr {$y + $height + $halo_y}]
      odb::dbBlockage_create $block $left [expr {$upper_y - $halo_y}] $right \
        [expr {$upper_y + $height + $halo_y}]
    } else {
      odb::dbBlockage_create $block $left [expr {$y - $halo_y}] $right [expr {$upper_y + $height + $halo_y}]
    }
  }

  # Every pin row must cross a Metal2 track, else the router finds no access
  # point on the grid for its pins. The row grid keeps the rows on tracks, and
  # this checks it for the bank size at hand.
  set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer Metal2]] getGridY]
  foreach name $banks {
    set inst [$block findInst $name]
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
        continue
      }
      set pin [$iterm getBBox]
      set crossed 0
      foreach track $tracks {
        if {$track >= [$pin yMin] && $track <= [$pin yMax]} {
          set crossed 1
          break
        }
      }
      if {!$crossed} {
        error "bank_macros.tcl: pin row of $name crosses no Metal2 track"
      }
      break
    }
  }
}

place_banks
