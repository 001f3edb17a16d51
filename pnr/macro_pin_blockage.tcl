# M5 blockage over the register files' pin strip

# The register file's M4 power stripes start 0.048 um inside its pin edge,
# in the strip that its M4 obstruction leaves open. A via from M5 that lands
# in that strip, or on a pin level with a stripe, leaves its M4 landing
# within spacing of the stripe. We block M5 from 0.036 um inside the pin
# edge to the obstruction, so that every via onto a pin lands on a track at
# or outside the edge and the pin is reached along M4 from outside.
set macro_name fakeregfile_128x64
set blockage_start 0.036

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set pin_layer [$tech findLayer M4]
set blockage_layer [$tech findLayer M5]
set master [[ord::get_db] findMaster $macro_name]

# End of the open strip in the master
set strip_end [$master getWidth]
foreach box [$master getObstructions] {
  if {[$box getTechLayer] eq $pin_layer} {
    set strip_end [expr {min($strip_end, [$box xMin])}]
  }
}
set start [expr {round($blockage_start * $dbu)}]

set count 0
foreach inst [$block getInsts] {
  if {[$inst getMaster] ne $master} {
    continue
  }
  set box [$inst getBBox]

  # The pins face left in R0 and MX, right in MY and R180
  switch [$inst getOrient] {
    R0 - MX {
      set x1 [expr {[$box xMin] + $start}]
      set x2 [expr {[$box xMin] + $strip_end}]
    }
    MY - R180 {
      set x1 [expr {[$box xMax] - $strip_end}]
      set x2 [expr {[$box xMax] - $start}]
    }
    default {
      error "macro_pin_blockage: [$inst getName] is [$inst getOrient], its pins face up or down"
    }
  }
  odb::dbObstruction_create $block $blockage_layer $x1 [$box yMin] $x2 [$box yMax]
  incr count
}
puts "macro_pin_blockage: M5 blocked over the pin strip of $count register files"
