# Rows, taps and end cells round the scratch's macros

# Row pieces narrower or lower than two strap pitches (5.4 um on M5 and M6) are
# dropped. Between macros and the core edge such a piece can miss every strap
# crossing, and the power grid then stops on its cut-off end cells. The units
# with register-file macros keep the platform's row cut, because they lose
# about a sixth of their rows to this rule and then fail global routing.
set strap_pitch 5.4
tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width [expr {2 * $strap_pitch}] \
  -row_min_height [expr {2 * $strap_pitch}]
