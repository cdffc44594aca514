# MACRO ORIENTATION AND TRACKS
# The register-file macros have their signal pins on M4 at three track
# pitches, and their M4 supply rails reach to within one spacing of the pin
# column. A pin is reached cleanly only by a wire on its own M4 track, so each
# macro is kept unflipped in y (R0 or MY, where MX and R180 put every pin half
# a pitch off the grid) and moved up and right by less than a pitch until its
# first signal pin lies on an M4 track and an M5 track.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set die [$block getDieArea]

proc track_shift {value origin pitch} {
  set offset [expr {($origin - $value) % $pitch}]
  return [expr {$offset < 0 ? $offset + $pitch : $offset}]
}

# M4 runs across at 48 nm from 12 nm, M5 up and down at 48 nm from 12 nm, as
# the platform's track script lays them out from the die's corner.
set m4_origin [expr {[$die yMin] + round(0.012 * $dbu)}]
set m5_origin [expr {[$die xMin] + round(0.012 * $dbu)}]
set pitch [expr {round(0.048 * $dbu)}]

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  set box [$inst getBBox]
  set x [$box xMin]
  set y [$box yMin]
  switch [$inst getOrient] {
    MX {$inst setOrient R0}
    R180 {$inst setOrient MY}
  }
  $inst setLocation $x $y

  # first signal pin
  set pin_box {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND}} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq {}} {
    $inst setPlacementStatus $status
    continue
  }
  set center_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set center_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set shift_x [track_shift $center_x $m5_origin $pitch]
  set shift_y [track_shift $center_y $m4_origin $pitch]
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  incr moved
}
puts "Macros set on the M4 and M5 tracks: $moved"
