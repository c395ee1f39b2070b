# =============================================================================
# macro_grid.tcl : macro pins centred on the routing tracks
# =============================================================================

# The router reaches a fakeram pin cleanly only along M4 from outside the
# macro. Where an M5 track crosses a pin, it drops vias onto the pin, whose
# M4 enclosure comes within 24 nm of the macro's supply rails, and pins
# next to each other short on M5. Each macro is moved by less than half a
# pitch so that its pins lie midway between M5 tracks and centred on M4
# tracks.

proc sbk_track_snap {value grid offset} {
  lassign $grid origin count step
  set origin [expr {$origin + round($offset * $step)}]
  return [expr {$origin + round(double($value - $origin) / $step) * $step}]
}

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set grid_x [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0]
set grid_y [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0]

# Blocks laid out by the flow itself have pins on the tracks already.
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock] || ![string match fake* [[$inst getMaster] getName]]} {
    continue
  }

  # Any signal pin on M4 gives the offset of all of them
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        if {[[$shape getTechLayer] getName] eq "M4"} {
          set pin_box [$iterm getBBox]
        }
      }
    }
    if {$pin_box ne ""} {
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  set center_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set center_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set shift_x  [expr {[sbk_track_snap $center_x $grid_x 0.5] - $center_x}]
  set shift_y  [expr {[sbk_track_snap $center_y $grid_y 0.0] - $center_y}]
  if {$shift_x == 0 && $shift_y == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  puts "macro_grid: [$inst getName] moved by $shift_x $shift_y"
}
