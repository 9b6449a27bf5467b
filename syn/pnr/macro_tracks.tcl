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

# Core supply straps on M5
#
# The platform's core grid lays its M5 straps in VDD and VSS pairs, 0.12 um
# wide and 0.072 um apart, every 5.4 um from 0.3 um past the core edge
# (centre of the first). A pin edge within a micron outside such a pair
# can't reach M5 beside it, and the router then lands on the pins from
# above the macro's own M4 straps. That left 676 M4 spacing faults at one
# L2 TLB column of the MMU, so each pin edge is kept 1 um clear of a pair.
set dbu             [$block getDbUnitsPerMicron]
set strap_first     [expr {[[$block getCoreArea] xMin] + round(0.24 * $dbu)}]
set strap_pitch     [expr {round(5.4 * $dbu)}]
set strap_span      [expr {round(0.312 * $dbu)}]
set strap_clearance [expr {round(1.0 * $dbu)}]

# Room between a pin edge at x and the nearest pair on its outer side
# (side -1 left, 1 right), negative where the pin lies under a pair
proc strap_room {x side first pitch span} {
  set offset [expr {($x - $first) % $pitch}]
  if {$side < 0} {
    return [expr {$offset - $span}]
  }
  if {$offset < $span} {
    return [expr {-$offset}]
  }
  return [expr {$pitch - $offset}]
}

proc whole_tracks {distance pitch} {
  return [expr {(($distance + $pitch - 1) / $pitch) * $pitch}]
}

# A moved macro must stay in the core and clear of every other macro
proc macro_fits {block inst shift_x shift_y} {
  set box [$inst getBBox]
  set x_min [expr {[$box xMin] + $shift_x}]
  set x_max [expr {[$box xMax] + $shift_x}]
  set y_min [expr {[$box yMin] + $shift_y}]
  set y_max [expr {[$box yMax] + $shift_y}]
  set core [$block getCoreArea]
  if {$x_min < [$core xMin] || $x_max > [$core xMax]} {
    return 0
  }
  foreach other [$block getInsts] {
    if {$other eq $inst || ![[$other getMaster] isBlock]} {
      continue
    }
    set other_box [$other getBBox]
    if {$x_min < [$other_box xMax] && $x_max > [$other_box xMin]
        && $y_min < [$other_box yMax] && $y_max > [$other_box yMin]} {
      return 0
    }
  }
  return 1
}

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

  # Away from a strap pair by whole tracks, or else across it
  set box [$inst getBBox]
  set side [expr {$pin_x - [$box xMin] < [$box xMax] - $pin_x ? -1 : 1}]
  set room [strap_room [expr {$pin_x + $shift_x}] $side $strap_first $strap_pitch $strap_span]
  if {$room < $strap_clearance} {
    set away [expr {-$side * [whole_tracks [expr {$strap_clearance - $room}] $x_pitch]}]
    set across [expr {$side * [whole_tracks [expr {$room + $strap_span + $strap_clearance}] $x_pitch]}]
    foreach move [list $away $across] {
      if {[macro_fits $block $inst [expr {$shift_x + $move}] $shift_y]} {
        set shift_x [expr {$shift_x + $move}]
        break
      }
    }
  }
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
