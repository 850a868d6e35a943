# The platform's register file macros have their signal pins in one M4 column
# at the macro edge. Where an M5 track crosses that column, the router drops
# vias onto the pins and its wires run into the macro's M4 power straps, which
# left hundreds of shorts beside each such macro. Each macro is therefore moved
# by less than one pitch so that its pin column lies half way between two M5
# tracks and its pins lie on M4 tracks, and the pins are reached along M4.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

proc nearest_offset {grid value} {
  set best ""
  foreach point $grid {
    set offset [expr {$point - $value}]
    if {$best eq "" || abs($offset) < abs($best)} {
      set best $offset
    }
  }
  return $best
}

proc track_points {block tech layer_name direction} {
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  if {$grid eq "NULL" || $grid eq ""} {
    error "no track grid on $layer_name"
  }
  if {$direction eq "x"} {
    return [$grid getGridX]
  }
  return [$grid getGridY]
}

set columns [track_points $block $tech M5 x]
set rows [track_points $block $tech M4 y]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }

  # First signal pin on M4
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M4"} {
          set pin_box [$iterm getBBox]
          break
        }
      }
      if {$pin_box ne ""} {
        break
      }
    }
    if {$pin_box ne ""} {
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  set centre_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set centre_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set pitch [expr {[lindex $columns 1] - [lindex $columns 0]}]
  set to_track [nearest_offset $columns $centre_x]
  if {$to_track >= 0} {
    set shift_x [expr {$to_track - $pitch / 2}]
  } else {
    set shift_x [expr {$to_track + $pitch / 2}]
  }
  set shift_y [nearest_offset $rows $centre_y]
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  puts "macro snap: [$inst getName] moved by $shift_x $shift_y"
}
