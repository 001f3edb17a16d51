# Register-file macros moved onto the M5 track grid

# The register file's M4 obstruction starts 0.1 um inside its pin edge and
# its M4 power stripes start at 0.048 um, so a via from M5 that lands on or
# just beside a pin leaves M4 patches against the stripes. We move each
# macro sideways, by under half a track, so that the nearest M5 track runs
# 0.018 um outside the pin edge, where the router leaves the pins clean.
set macro_name fakeregfile_128x64
set track_outside 0.018

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set pattern [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0]
set origin [lindex $pattern 0]
set pitch [lindex $pattern 2]
set offset [expr {round($track_outside * $dbu)}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne $macro_name} {
    continue
  }
  set box [$inst getBBox]

  # Wanted track position, by the side the pins face
  switch [$inst getOrient] {
    R0 - MX {
      set wanted [expr {[$box xMin] - $offset}]
    }
    MY - R180 {
      set wanted [expr {[$box xMax] + $offset}]
    }
    default {
      puts "macro_place_post: [$inst getName] is [$inst getOrient], not moved"
      continue
    }
  }
  set track [expr {$origin + round(double($wanted - $origin) / $pitch) * $pitch}]
  set shift [expr {$track - $wanted}]

  set status [$inst getPlacementStatus]
  set location [$inst getLocation]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[lindex $location 0] + $shift}] [lindex $location 1]
  $inst setPlacementStatus $status
}
