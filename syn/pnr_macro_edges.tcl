# Macro edge helpers for the layout hooks

# Return the next routing layer above a layer
proc routing_layer_above {layer} {
  set above [$layer getUpperLayer]
  while {$above ne "NULL" && $above ne "" && [$above getType] ne "ROUTING"} {
    set above [$above getUpperLayer]
  }
  if {$above eq "NULL" || $above eq ""} {
    error "no routing layer above [$layer getName]"
  }
  return $above
}

# Return a box's corners as a list
proc box_rect {box} {
  return [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}

# Return the edge of the outer rectangle that an inner one touches
proc rect_edge {inner outer} {
  lassign $inner x1 y1 x2 y2
  lassign $outer ox1 oy1 ox2 oy2
  if {$x1 == $ox1} {
    return left
  } elseif {$x2 == $ox2} {
    return right
  } elseif {$y1 == $oy1} {
    return bottom
  } elseif {$y2 == $oy2} {
    return top
  }
  return inside
}
