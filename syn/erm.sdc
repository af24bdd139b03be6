# Erromango engine constraints, for the whole block and for each unit as a top

set clock_period 2500

# port budgets in ps
set input_delay_max 600
set input_delay_min 60
set output_delay_max 600
set output_delay_min 0
set output_load 2.0
set pool_user_delay_max 450
set dma_macro_hold_uncertainty 20

create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against clk_io, a virtual copy of clk that stands for the
# flops of the neighbouring units, which hang on the same clock tree. Layout
# times each corner in a mode of its own and gives clk_io the latency of the
# tree at that corner, so port paths are not padded for hold against an edge
# that no real neighbour has.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_io}]

set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs] [list $clock_port $reset_port]]

set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

set_output_delay -clock clk_io -max $output_delay_max [all_outputs]
set_output_delay -clock clk_io -min $output_delay_min [all_outputs]
set_load $output_load [all_outputs]

# A unit's paths from an input straight to an output keep the 1,300 ps between
# the two port delays. They are ready signals that answer a valid or an address
# in the same cycle, operands on their way to the ALU, selects from settled
# configuration, the reset and the pool's user events, and registering them would
# move a handshake or a result by a cycle. Three chains cross two units in one
# cycle, and only the whole-block synthesis times them end to end.

# erm_comm_table takes the pool's user events straight into a FIFO, under
# 400 ps in synthesis, so those outputs are due 150 ps later than the rest.
# The events are picked from the pool's free list and a kill in the same cycle.
set pool_user_ports [get_ports -quiet uxp_comm_user_*]
if {[llength $pool_user_ports] > 0} {
  set_output_delay -clock clk_io -max $pool_user_delay_max $pool_user_ports
}

# Every macro input has a 50 ps hold time, more than a flop's clock-to-output at the fast
# corner, so each flop that feeds a macro of erm_dma gets hold buffers. After routing, the
# reorder buffer's write data from the R path still missed hold by 5.7 ps, because routing
# moves these short paths after the last hold repair. The macros written from the R path
# (the reorder buffer and the hold queue) carry 10 ps more hold uncertainty at their clock
# pins, so that repair leaves room for routing. Every other path keeps 10 ps, because the
# unit's hold repair is already close to its buffer limit (see Layout settings in the
# physical design document).
set dma_macros [get_cells -quiet -filter "ref_name =~ fake*" {u_rob.* u_rd_resp.*}]
if {[llength [get_ports -quiet dma_tx_beat_valid]] > 0 && [llength $dma_macros] > 0} {
  set_clock_uncertainty -hold $dma_macro_hold_uncertainty \
      [get_pins -of_objects $dma_macros -filter "direction == input && is_clock"]
}

# reset
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  # At the block's top, rst_n is asynchronous and only clears the reset
  # synchronizer, whose two flops release the core reset on clk, so no path
  # from it is timed.
  set_false_path -from $reset_port
} else {
  # A unit's rst_n comes from the synchronizer's flop, so its release is timed.
  set_input_delay -clock clk_io -max $input_delay_max $reset_port
  set_input_delay -clock clk_io -min $input_delay_min $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
}
