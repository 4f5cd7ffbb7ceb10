# SOLVER WORKING STORE
# The 21 register files of u_ws_a, u_ws_b and u_ws_c are placed and locked here, one row of seven a
# store, with a channel of about 19 um in front of every pin column and cell rows between the rows and the
# die edges. The macro placer had stacked them up to five high against the die edge with 10 um
# channels, and the router left its violations at those pin columns.
set block [ord::get_db_block]
set core [$block getCoreArea]
set units [$block getDefUnits]

# Every pin edge sits midway between two pairs of the grid's M5 straps, which repeat every 5.4 um
# from 0.3 um past the core edge and span 0.312 um a pair. A pair over a pin column shuts its pins in.
set strap_pitch [expr {round(5.4 * $units)}]
set strap_gap_middle [expr {round((0.3 + 0.312 + (5.4 - 0.312) / 2.0) * $units)}]
set channel_min [expr {round(18.0 * $units)}]
set row_gap [expr {round(24.0 * $units)}]
set edge_gap [expr {round(14.0 * $units)}]

set rows {}
foreach store {u_ws_a u_ws_b u_ws_c} {
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock] && [string match "u_solve.${store}.*" [$inst getName]]} {
      lappend macros $inst
    }
  }
  if {[llength $macros] > 0} {
    lappend rows [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
  }
}

# Pins are on the left edge in R0, so each macro sits one channel right of the one before.
set top [expr {[$core yMax] - $edge_gap}]
foreach macros $rows {
  set master [[lindex $macros 0] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set pitch [expr {int(ceil(double($width + $channel_min) / $strap_pitch)) * $strap_pitch}]
  set right [expr {[$core xMax] - $edge_gap - $width - ([llength $macros] - 1) * $pitch}]
  set phase [expr {[$core xMin] + $strap_gap_middle}]
  set x [expr {$phase + (($right - $phase) / $strap_pitch) * $strap_pitch}]
  set y [expr {$top - $height}]
  foreach inst $macros {
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus LOCKED
    set x [expr {$x + $pitch}]
  }
  set top [expr {$y - $row_gap}]
}
