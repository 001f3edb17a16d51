# Four register files in a row, as the macro placer packs them in the block:
# the first faces right into the pins of the second across 4.8 um, and the
# last two face left onto a neighbour's back across 2.15 um. The row is set
# 0.020 um off the position that puts an M5 track just outside each pin
# edge, so that a track runs over the pins.

set y 25.536
set offset 0.020
foreach {tile x orient} {2 18.130 MY 0 31.326 R0 1 41.838 R0 3 52.350 R0} {
  place_macro -macro_name "u_ram.g_tiles.g_tile\\\[$tile\\\].u_macro" \
    -location [list [expr {$x + $offset}] $y] -orientation $orient
}
