# Rows, taps and end cells around the macros
#
# Row pieces narrower or lower than two strap pitches (5.4 um on M5 and M6) are
# dropped. Between macros and the core edge such a piece can miss every strap
# crossing, and the power grid then stops on its cut-off end cells. Only the
# scratch takes this rule, because the units with register-file macros lose
# about a sixth of their rows to it and then fail global routing.

set strap_pitch 5.4
tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width [expr {2 * $strap_pitch}] \
  -row_min_height [expr {2 * $strap_pitch}]
