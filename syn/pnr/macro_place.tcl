# The register files have every signal pin on their left edge, and the macro
# placer left one of these edges 2.6 um from a neighbour, where the router
# cannot reach the pins. The macros are placed again in rows, unturned, so
# that every channel between them holds exactly one edge of pins.
set channel 6.0  ;# um
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]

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
  set width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  if {$x + $width + $halo_x > $core_right} {
    set x [expr {$core_x + $channel}]
    set y [expr {$y + $row_height + 2 * $halo_y}]
    set row_height 0.0
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -allow_overlap
  set row_height [expr {max($row_height, $height)}]
  set x [expr {$x + $width + $channel}]
}

foreach macro $macros {
  [lindex $macro 1] setPlacementStatus LOCKED
}
