# Macro pins onto the routing tracks

# Every RAM macro of the platform has its signal pins on one edge, on a
# horizontal layer, at the pitch of that layer's tracks. Each macro is moved
# by less than one pitch so that its pins lie on their own layer's tracks and
# the nearest track of the layer above runs just outside the pin edge. Where
# a track of that layer lies over the pins, the router puts vias inside the
# pins and their metal reaches the macro's supply straps and obstruction.

source [file join [file dirname [info script]] pnr_macro_edges.tcl]

set block [ord::get_db_block]

# Return the shift that brings value onto origin plus a multiple of step
proc shift_to_grid {value origin step} {
  set offset [expr {($value - $origin) % $step}]
  if {$offset > $step / 2} {
    return [expr {$step - $offset}]
  }
  return [expr {-$offset}]
}

# Return the origin and pitch of a layer's tracks along one axis
proc track_pattern {block layer axis} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL" || $grid eq ""} {
    error "no tracks on [$layer getName]"
  }
  if {$axis eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  if {[llength $lines] < 2} {
    error "fewer than two $axis tracks on [$layer getName]"
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set box [$inst getBBox]

  # Collect the signal pins and their layer
  set signal_pins [macro_signal_pins $inst]
  set pin_layer [dict get $signal_pins layer]
  set pins [dict get $signal_pins pins]
  if {[llength $pins] == 0} {
    continue
  }

  # Find the edge that holds every pin
  set edges {}
  foreach pin $pins {
    dict set edges [rect_edge $pin [box_rect $box]] 1
  }
  if {[dict size $edges] != 1 || [dict exists $edges inside]} {
    puts "macro tracks: $name keeps its place, its pins lie on [dict keys $edges]"
    continue
  }
  set edge [dict keys $edges]

  # Pins along a side edge lie on horizontal tracks and meet vertical ones
  set cross_layer [routing_layer_above $pin_layer]
  set half_width [expr {[$cross_layer getWidth] / 2}]
  lassign [lindex $pins 0] pin_x1 pin_y1 pin_x2 pin_y2
  if {$edge eq "left" || $edge eq "right"} {
    lassign [track_pattern $block $pin_layer y] origin step
    set dy [shift_to_grid [expr {($pin_y1 + $pin_y2) / 2}] $origin $step]
    lassign [track_pattern $block $cross_layer x] origin step
    if {$edge eq "left"} {
      set dx [shift_to_grid [expr {[$box xMin] - $half_width}] $origin $step]
    } else {
      set dx [shift_to_grid [expr {[$box xMax] + $half_width}] $origin $step]
    }
  } else {
    lassign [track_pattern $block $pin_layer x] origin step
    set dx [shift_to_grid [expr {($pin_x1 + $pin_x2) / 2}] $origin $step]
    lassign [track_pattern $block $cross_layer y] origin step
    if {$edge eq "bottom"} {
      set dy [shift_to_grid [expr {[$box yMin] - $half_width}] $origin $step]
    } else {
      set dy [shift_to_grid [expr {[$box yMax] + $half_width}] $origin $step]
    }
  }
  if {$dx == 0 && $dy == 0} {
    continue
  }

  # Move the macro and check that it keeps clear of the others
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  set box [$inst getBBox]
  foreach other [$block getInsts] {
    if {$other eq $inst || ![[$other getMaster] isBlock]} {
      continue
    }
    set other_box [$other getBBox]
    if {[$box xMin] < [$other_box xMax] && [$other_box xMin] < [$box xMax]
        && [$box yMin] < [$other_box yMax] && [$other_box yMin] < [$box yMax]} {
      error "$name overlaps [$other getName] after its move onto the tracks"
    }
  }
  set core [$block getCoreArea]
  if {[$box xMin] < [$core xMin] || [$box xMax] > [$core xMax]
      || [$box yMin] < [$core yMin] || [$box yMax] > [$core yMax]} {
    error "$name leaves the core after its move onto the tracks"
  }
  puts "macro tracks: $name pins $edge, moved by $dx $dy"
  incr moved
}
puts "macro tracks: $moved macros moved"
