# Macro pins between the vertical tracks
#
# The register-file macros have their signal pins on M4 at one edge, 24 nm
# wide, with the macro's own M4 supply straps 24 nm further in. The router
# left most of its spacing faults at the macros whose pins an M5 track
# crossed, and few where the pins lay between two tracks. Each macro is
# therefore moved by less than half a track so that its pins sit midway
# between two M5 tracks. The pins also stay centred on the M4 tracks.
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc track_origin_pitch {coordinates} {
  set origin [lindex $coordinates 0]
  return [list $origin [expr {[lindex $coordinates 1] - $origin}]]
}

# Offset that brings a coordinate onto origin + k * pitch
proc track_shift {coordinate origin pitch} {
  set shift [expr {($origin - $coordinate) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  return $shift
}

lassign [track_origin_pitch [[$block findTrackGrid [$tech findLayer M5]] getGridX]] x_origin x_pitch
lassign [track_origin_pitch [[$block findTrackGrid [$tech findLayer M4]] getGridY]] y_origin y_pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # First signal pin stands for the whole edge
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set shift_x [track_shift $pin_x [expr {$x_origin + $x_pitch / 2}] $x_pitch]
  set shift_y [track_shift $pin_y $y_origin $y_pitch]
  if {$shift_x == 0 && $shift_y == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  puts "macro_tracks: [$inst getName] moved by $shift_x $shift_y"
}
