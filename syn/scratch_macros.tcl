# Scratch macros in four bit slices, with the page map along the top

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set data_width 33.25
set data_height 84.0
set map_width 4.18
set map_height 42.0
set channel 40.0
set gap 4.0

proc data_macro {bank col} {
  return "u_banks.g_bank\[$bank\].u_ram.g_macros.g_row\[0\].g_col\[$col\].g_256x256.u_macro"
}

proc map_macro {row} {
  return "u_xlate.u_map.g_macros.g_row\[$row\].g_col\[0\].g_512x8.u_macro"
}

# Column j of every bank holds line bits 256j to 256j+255, and the write mux and
# both read muxes of those bits connect to that column of all eight banks. Each
# slice therefore stands as two stacks of four macros whose pins face one
# channel, where its share of the muxes is placed. Every macro keeps 1 um or
# less, or a full row area, to the core edge, so no row piece is left out of
# reach of the straps.
set slice_width [expr {2 * $data_width + $channel}]
set slices_width [expr {4 * $slice_width + 3 * $gap}]
set slice_lx [expr {$core_lx + (($core_ux - $core_lx) - $slices_width) / 2}]
for {set col 0} {$col < 4} {incr col} {
  set left_x [expr {$slice_lx + $col * ($slice_width + $gap)}]
  set right_x [expr {$left_x + $data_width + $channel}]
  for {set level 0} {$level < 4} {incr level} {
    set y [expr {$core_ly + 1.0 + $level * ($data_height + $gap)}]
    place_macro -macro_name [data_macro $level $col] -location [list $left_x $y] -orientation MY
    place_macro -macro_name [data_macro [expr {$level + 4}] $col] -location [list $right_x $y] \
      -orientation R0
  }
}

# A page-map macro is narrower than the 5.4 um pitch of the M5 straps, and one
# whose edge falls on its only strap pair gets no via to that net. Each one is
# therefore centred on a pair (VSS at 0.3 um from the core edge and VDD 0.192 um
# to its right, repeated every pitch), two pitches from the next.
set strap_pitch 5.4
set strap_pair_centre [expr {0.3 + 0.192 / 2}]
set map_pitch [expr {2 * $strap_pitch}]
set map_first [expr {round((($core_ux - $core_lx) - 32 * $map_pitch) / 2 / $strap_pitch)}]
set map_y [expr {$core_uy - 1.0 - $map_height}]
for {set row 0} {$row < 32} {incr row} {
  set centre [expr {$core_lx + $strap_pair_centre + ($map_first + 2 * $row) * $strap_pitch}]
  set x [expr {$centre - $map_width / 2}]
  place_macro -macro_name [map_macro $row] -location [list $x $map_y] -orientation R0
}
