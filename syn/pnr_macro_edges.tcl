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

# Return a macro's signal pin layer, its pins in the layout and their shapes
# in the master, as a dict of layer, pins and shapes
proc macro_signal_pins {inst} {
  set layer ""
  set pins {}
  set shapes {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        set shape_layer [$shape getTechLayer]
        if {$layer eq ""} {
          set layer $shape_layer
        } elseif {[$shape_layer getName] ne [$layer getName]} {
          error "[$inst getName] has signal pins on [$layer getName] and [$shape_layer getName]"
        }
        lappend shapes [box_rect $shape]
      }
    }
    lappend pins [box_rect [$iterm getBBox]]
  }
  return [dict create layer $layer pins $pins shapes $shapes]
}
