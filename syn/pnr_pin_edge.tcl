# Via keep-out inside the macro pin edges

# The register-file macros leave a gap of 0.1 um between their pin edge and
# their M4 obstruction, and their M4 supply straps run through that gap up to
# 48 nm from the edge, level with some of the pins. The layer above the pins
# is open over the macro, so where the tracks just outside the edge were
# taken, the router dropped vias onto the pins from the first M5 tracks
# inside the edge, and the M4 metal of each such via touched a supply strap.
# Block the layer above the pins over that gap, ending one spacing short of
# the edge so that the track just outside the edge stays free, and clear of
# the supply straps, which would otherwise overlap it. The flow's final
# report removes every routing obstruction after the route.

source [file join [file dirname [info script]] pnr_macro_edges.tcl]

set block [ord::get_db_block]

# Return the distance from a master's pin edge to its nearest obstruction
# on the pin layer, in the master's own coordinates
proc obstruction_depth {master edge pin_layer} {
  set width [$master getWidth]
  set height [$master getHeight]
  set depth ""
  foreach obs [$master getObstructions] {
    if {[[$obs getTechLayer] getName] ne [$pin_layer getName]} {
      continue
    }
    switch $edge {
      left {set distance [$obs xMin]}
      right {set distance [expr {$width - [$obs xMax]}]}
      bottom {set distance [$obs yMin]}
      top {set distance [expr {$height - [$obs yMax]}]}
    }
    if {$depth eq "" || $distance < $depth} {
      set depth $distance
    }
  }
  if {$depth eq ""} {
    error "[$master getName] has no obstruction on [$pin_layer getName]"
  }
  return $depth
}

# Return the parts of a rectangle that lie outside another one
proc subtract_rect {rect cut} {
  lassign $rect x1 y1 x2 y2
  lassign $cut cx1 cy1 cx2 cy2
  if {$cx1 >= $x2 || $cx2 <= $x1 || $cy1 >= $y2 || $cy2 <= $y1} {
    return [list $rect]
  }
  set parts {}
  if {$cx1 > $x1} {
    lappend parts [list $x1 $y1 $cx1 $y2]
  }
  if {$cx2 < $x2} {
    lappend parts [list $cx2 $y1 $x2 $y2]
  }
  set mid_x1 [expr {max($x1, $cx1)}]
  set mid_x2 [expr {min($x2, $cx2)}]
  if {$cy1 > $y1} {
    lappend parts [list $mid_x1 $y1 $mid_x2 $cy1]
  }
  if {$cy2 < $y2} {
    lappend parts [list $mid_x1 $cy2 $mid_x2 $y2]
  }
  return $parts
}

# Collect the supply wires of every layer
set supply_boxes {}
foreach net [$block getNets] {
  if {[$net getSigType] ne "POWER" && [$net getSigType] ne "GROUND"} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if {[$sbox isVia]} {
        continue
      }
      lappend supply_boxes [list [[$sbox getTechLayer] getName] \
        [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
    }
  }
}

set blocked 0
set pieces 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  set box [$inst getBBox]

  # Find the pin layer and the pin edge, in the layout and in the master
  set signal_pins [macro_signal_pins $inst]
  set pin_layer [dict get $signal_pins layer]
  set edges {}
  set master_edges {}
  set outline [list 0 0 [$master getWidth] [$master getHeight]]
  foreach pin [dict get $signal_pins pins] {
    dict set edges [rect_edge $pin [box_rect $box]] 1
  }
  foreach shape [dict get $signal_pins shapes] {
    dict set master_edges [rect_edge $shape $outline] 1
  }
  if {$pin_layer eq ""} {
    continue
  }
  if {[dict size $edges] != 1 || [dict exists $edges inside]
      || [dict size $master_edges] != 1 || [dict exists $master_edges inside]} {
    error "$name has its signal pins on [dict keys $edges], expected one edge"
  }
  set edge [dict keys $edges]

  # Size the keep-out from the master's gap and the upper layer's spacing
  set via_layer [routing_layer_above $pin_layer]
  set depth [obstruction_depth $master [dict keys $master_edges] $pin_layer]
  set spacing [$via_layer getSpacing]
  if {$depth <= $spacing} {
    puts "pin edge: $name has no gap inside its pin edge"
    continue
  }

  # Block the upper layer over the gap, along the whole edge
  switch $edge {
    left {
      set rect [list [expr {[$box xMin] + $spacing}] [$box yMin] \
        [expr {[$box xMin] + $depth}] [$box yMax]]
    }
    right {
      set rect [list [expr {[$box xMax] - $depth}] [$box yMin] \
        [expr {[$box xMax] - $spacing}] [$box yMax]]
    }
    bottom {
      set rect [list [$box xMin] [expr {[$box yMin] + $spacing}] \
        [$box xMax] [expr {[$box yMin] + $depth}]]
    }
    top {
      set rect [list [$box xMin] [expr {[$box yMax] - $depth}] \
        [$box xMax] [expr {[$box yMax] - $spacing}]]
    }
  }

  # Keep the blockage clear of the supply straps on that layer, by the
  # spacing that the wider of the two shapes needs
  lassign $rect rx1 ry1 rx2 ry2
  set strip_width [expr {min($rx2 - $rx1, $ry2 - $ry1)}]
  set parts [list $rect]
  foreach supply $supply_boxes {
    lassign $supply layer_name sx1 sy1 sx2 sy2
    if {$layer_name ne [$via_layer getName]} {
      continue
    }
    set strap_width [expr {min($sx2 - $sx1, $sy2 - $sy1)}]
    set clearance [$via_layer getSpacing [expr {max($strip_width, $strap_width)}]]
    set cut [list [expr {$sx1 - $clearance}] [expr {$sy1 - $clearance}] \
      [expr {$sx2 + $clearance}] [expr {$sy2 + $clearance}]]
    set remaining {}
    foreach part $parts {
      lappend remaining {*}[subtract_rect $part $cut]
    }
    set parts $remaining
  }
  foreach part $parts {
    odb::dbObstruction_create $block $via_layer {*}$part
    incr pieces
  }
  incr blocked
}
puts "pin edge: $blocked macro pin edges blocked in $pieces pieces"
