# Vias on the first M5 track inside a register file pin column land on M4
# between the macro's power straps and short to them. A V4 obstruction on that
# track makes the router reach each pin along M4 or from the track outside.
# An M4 obstruction there would count as wide metal and crowd the column.
# The flow deletes routing obstructions before it writes the final DEF.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set cut [$tech findLayer V4]
set grid [$block findTrackGrid [$tech findLayer M5]]
if {$grid eq "NULL" || $grid eq ""} {
  error "no track grid on M5"
}
set tracks [$grid getGridX]
set pitch [expr {[lindex $tracks 1] - [lindex $tracks 0]}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }

  # Pin column on M4
  set pin_left ""
  set pin_right ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] ne "M4"} {
          continue
        }
        set pin_box [$iterm getBBox]
        if {$pin_left eq "" || [$pin_box xMin] < $pin_left} {
          set pin_left [$pin_box xMin]
        }
        if {$pin_right eq "" || [$pin_box xMax] > $pin_right} {
          set pin_right [$pin_box xMax]
        }
      }
    }
  }
  if {$pin_left eq ""} {
    continue
  }
  if {$pin_right - $pin_left > $pitch} {
    puts "macro pin keepout: [$inst getName] has M4 pins on more than one edge, left as it is"
    continue
  }

  # First M5 track inside the column
  set outline [$inst getBBox]
  set centre [expr {([$outline xMin] + [$outline xMax]) / 2}]
  if {$pin_right <= $centre} {
    set x1 ""
    foreach track $tracks {
      if {$track > $pin_right} {
        set x1 $track
        break
      }
    }
    set x2 [expr {$x1 + $pitch}]
  } else {
    set x2 ""
    foreach track $tracks {
      if {$track >= $pin_left} {
        break
      }
      set x2 $track
    }
    set x1 [expr {$x2 - $pitch}]
  }
  odb::dbObstruction_create $block $cut $x1 [$outline yMin] $x2 [$outline yMax]
  puts "macro pin keepout: [$inst getName] V4 $x1 to $x2"
}
