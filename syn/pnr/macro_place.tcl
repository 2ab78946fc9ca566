# The register files have every signal pin on their left edge, and the macro
# placer left one of these edges 2.6 um from a neighbour, where the router
# cannot reach the pins. The macros are placed again in rows, unturned, so
# that every channel between them holds exactly one edge of pins.
set channel 6.0  ;# um
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]

# The pins are 24 nm squares on the macro's edge, and a supply rail of the
# macro starts 24 nm behind them. Where a track of the vertical layer above
# runs just inside the edge, the router drops its via on the pin and the via's
# enclosure breaks the spacing to the rail. Each left edge is therefore put
# on a track of that layer, which keeps every via on the pins clear.
proc edge_tracks {block tech master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
          set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
          if {$above eq "NULL" || [set grid [$block findTrackGrid $above]] eq "NULL"} {
            return {}
          }
          return [lsort -integer [$grid getGridX]]
        }
      }
    }
  }
  return {}
}

proc on_track {tracks x dbu} {
  set position [expr {round($x * $dbu)}]
  set index [lsearch -sorted -integer -bisect $tracks $position]
  if {$index < 0 || [lindex $tracks $index] != $position} {
    incr index
  }
  if {$index >= [llength $tracks]} {
    return $x
  }
  return [expr {[lindex $tracks $index] / double($dbu)}]
}

# MACROS BY NAME
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    $inst setPlacementStatus PLACED
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# ROWS
set x [expr {$core_x + $channel}]
set y [expr {$core_y + $halo_y}]
set row_height 0.0
foreach macro $macros {
  lassign $macro name inst
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set tracks [edge_tracks $block $tech $master]
  set left [on_track $tracks $x $dbu]
  if {$left + $width + $halo_x > $core_right} {
    set x [expr {$core_x + $channel}]
    set left [on_track $tracks $x $dbu]
    set y [expr {$y + $row_height + 2 * $halo_y}]
    set row_height 0.0
  }
  place_macro -macro_name $name -location [list $left $y] -orientation R0 -allow_overlap
  set row_height [expr {max($row_height, $height)}]
  set x [expr {$left + $width + $channel}]
}

foreach macro $macros {
  [lindex $macro 1] setPlacementStatus LOCKED
}
