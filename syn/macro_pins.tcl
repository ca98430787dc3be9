# Macro pins between M5 tracks
#
# The platform's memory macros have their M4 pins 24 nm from the ends of their
# own power stripes. Where an M5 track crosses such a pin, the router enters it
# with a via whose M4 enclosure comes within 20 nm of the stripe end and breaks
# the end-of-line rule (314 violations along one macro edge on kp_wave). We
# shift every macro sideways by less than one M5 pitch so that its pin edge
# lies between two tracks, and the router then enters the pins on M4.
set block [ord::get_db_block]
set m5_grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$m5_grid getGridPatternX 0] track_origin track_count track_pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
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

  set pin_width [expr {[$pin_box xMax] - [$pin_box xMin]}]
  set offset [expr {([$pin_box xMin] - $track_origin) % $track_pitch}]
  set wanted [expr {($track_pitch - $pin_width) / 2}]
  set shift [expr {$wanted - $offset}]
  if {$shift > $track_pitch / 2} {
    set shift [expr {$shift - $track_pitch}]
  } elseif {$shift < -$track_pitch / 2} {
    set shift [expr {$shift + $track_pitch}]
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro [$inst getName] moved [expr {$shift / 1000.0}] um"
}
