# PORT PINS CLEAR OF THE MACROS
# A port pin on the die edge beside a macro brings its wire into the channels where the macro's own
# pin column escapes, which is where the router left its last violations. Every stretch of an edge
# that faces a macro within port_reach is therefore taken from the pin placer, with port_margin to
# either side.
set port_reach 40.0
set port_margin 10.0

set block [ord::get_db_block]
set die [$block getDieArea]
set units [expr {double([$block getDefUnits])}]
set die_box [list [expr {[$die xMin] / $units}] [expr {[$die yMin] / $units}] \
  [expr {[$die xMax] / $units}] [expr {[$die yMax] / $units}]]
lassign $die_box die_left die_bottom die_right die_top

# stretches of each edge, in um along it
set stretches [dict create bottom {} top {} left {} right {}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [expr {[$box xMin] / $units}]
  set bottom [expr {[$box yMin] / $units}]
  set right [expr {[$box xMax] / $units}]
  set top [expr {[$box yMax] / $units}]
  set across [list [expr {$left - $port_margin}] [expr {$right + $port_margin}]]
  set along [list [expr {$bottom - $port_margin}] [expr {$top + $port_margin}]]
  if {$bottom - $die_bottom < $port_reach} {
    dict lappend stretches bottom $across
  }
  if {$die_top - $top < $port_reach} {
    dict lappend stretches top $across
  }
  if {$left - $die_left < $port_reach} {
    dict lappend stretches left $along
  }
  if {$die_right - $right < $port_reach} {
    dict lappend stretches right $along
  }
}

# merged and clipped to the edge
set exclusions {}
dict for {edge spans} $stretches {
  set length [expr {$edge in {bottom top} ? $die_right - $die_left : $die_top - $die_bottom}]
  set merged {}
  foreach span [lsort -real -index 0 $spans] {
    lassign $span from to
    set from [expr {max(0.0, $from)}]
    set to [expr {min($length, $to)}]
    if {[llength $merged] > 0 && $from <= [lindex $merged end 1]} {
      lset merged end 1 [expr {max([lindex $merged end 1], $to)}]
    } else {
      lappend merged [list $from $to]
    }
  }
  foreach span $merged {
    lappend exclusions -exclude [format "%s:%.2f-%.2f" $edge {*}$span]
  }
}

puts "port_pins: [expr {[llength $exclusions] / 2}] stretches excluded: $exclusions"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $exclusions]
