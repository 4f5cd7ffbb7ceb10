# PIN COLUMNS ON TRACKS
# The macros have every signal pin in one column on a horizontal layer at a side edge, with their
# own supply rails 24 to 72 nm inside it. A via to the vertical layer above that lands between the
# pins and the rails cannot keep its spacing to the rails, so each macro is moved by less than one
# track pitch to put a track of that layer on its pin edge and the next one beyond the pins.
set block [ord::get_db_block]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # pin columns as placed
  set columns {}
  set pin_layer ""
  foreach term [$inst getITerms] {
    set mterm [$term getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL"} {
          continue
        }
        set pin_layer $layer
        set rect [odb::Rect]
        $rect init [$box xMin] [$box yMin] [$box xMax] [$box yMax]
        [$inst getTransform] apply $rect
        dict set columns "[$rect xMin] [$rect xMax]" 1
      }
    }
  }
  if {$pin_layer eq ""} {
    continue
  }

  # vertical tracks of the layer above
  set above [[$pin_layer getTech] findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set grid [$block findTrackGrid $above]
  if {$grid eq "NULL"} {
    continue
  }
  set tracks [$grid getGridX]
  set pitch [expr {[lindex $tracks 1] - [lindex $tracks 0]}]
  set origin [lindex $tracks 0]

  # shift that puts a track on the edge of the macro that holds the pins
  lassign [lindex [dict keys $columns] 0] left right
  set box [$inst getBBox]
  set edge [expr {$left == [$box xMin] ? $left : $right}]
  set shift [expr {($origin - $edge) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift > 0 ? $shift - $pitch : $shift + $pitch}]
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_align: [$inst getName] moved [expr {$shift / double([$block getDefUnits])}] um"
}
