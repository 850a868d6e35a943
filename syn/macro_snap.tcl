# The platform's register file macros have their signal pins in one M4 column
# at the macro edge, and the placer puts macros on the site grid, which is not
# the M5 track grid. A column that falls between two M5 tracks can only be
# reached by wires that run into the macro's M4 power straps, so each macro is
# moved by less than one pitch to centre its pin column on an M5 track and its
# pins on M4 tracks.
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
  set shift_x [nearest_offset $columns $centre_x]
  set shift_y [nearest_offset $rows $centre_y]
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  puts "macro snap: [$inst getName] moved by $shift_x $shift_y"
}
