# Erromango engine constraints, for the whole block and for each unit as a top

set clock_period 2500

# Every port between two units is split at one time in the cycle. The driving
# unit must settle the port by that time and the receiving unit may use the rest
# of the cycle, so the output delay of one side and the input delay of the other
# add up to the period. Both sides read the same name, because a net keeps its
# name at both ports.
set port_split 600
set port_hold 20
set output_load 2.0
set dma_macro_hold_uncertainty 20

# Ports split later than the rest, in ps. Each is made through logic after the
# driving unit's registers, and the reading unit takes it into few enough gates
# to give up the time. The figures come from synthesis of each unit alone with
# every split at 600 ps and wires by fan-out, unless they name a layout:
#   uxp_comm_user_*: erm_comm_table writes the pool's user events straight
#     into a FIFO (under 400 ps), so erm_uxp may make them from the pool's free
#     pick and a kill in the same cycle
#   uxp_rx_beat_ready, uxp_tx_*_send_valid: erm_uxp missed by up to 555 ps,
#     and the receive parser and the packet builder kept over 1,100 ps
#   seq_cq_cpl: erm_coll_seq missed by 109 ps, erm_cq_writer kept 310 ps
#   scr_tx_rd_ready, scr_cmb_rd_ready: erm_scratch missed by 42 ps, and the
#     packet builder and the combine path kept over 1,100 ps
#   comm_rx_rsp: erm_comm_table gives the receive classification copy's read
#     data through its row mux and missed by 92.0 ps in layout, and the
#     receive parser kept 579 ps on it
#   cmb_alu_left, cmb_alu_right: erm_combine missed by 48 ps in synthesis
#     and by 4.7 ps in layout at a 700 ps split, and the ALU's layout kept
#     218 ps on them at 600 ps
set late_ports {
  uxp_comm_user_* 2050
  uxp_rx_beat_ready 1300
  uxp_tx_host_send_valid 1300
  uxp_tx_local_send_valid 1300
  seq_cq_cpl 800
  scr_tx_rd_ready 1000
  scr_cmb_rd_ready 1000
  comm_rx_rsp 800
  cmb_alu_left 750
  cmb_alu_right 750
}

# The block's own interfaces face the NIC and the host bus, which keep 600 ps
# of the cycle on their side of every port, in and out.
set external_ports {m_axi_* s_axil_* irq m_axis_tx_* s_axis_rx_*}
set external_delay 600

# Ports whose boundary closes under no split, timed by whole-block synthesis.
# The driving unit makes each through logic after its registers and missed
# 550 ps in synthesis alone, while the reading unit takes it deep into its own
# logic: the scratch's read requests into its page translation, the combine
# path's beat into its operand lines, and the ready, start and commit handshakes
# below, whose readers were not measured. In unit runs these ports keep the
# earlier 600 ps input and output delays, which do not add up to the period.
# Whole-block synthesis, which has no unit ports, times every path through
# them end to end.
set whole_block_ports {
  tx_scr_rd_valid tx_scr_rd_addr dma_scr_rd_valid dma_scr_rd_addr
  cmb_scr_rd_valid cmb_scr_rd_addr scr_dma_rd_ready
  uxp_cmb_beat uxp_tx_host_send uxp_seq_post_ready
  tx_uxp_host_start tx_dma_beat_ready seq_comm_commit_valid
}
set whole_block_delay 600

# A path from an input straight to an output is timed against a clock of its
# own (see below), with the 600 ps port delays that every port had before the
# budgets were split, which leave such a path 1,300 ps.
set through_delay 600

create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against clk_io, a virtual copy of clk that stands for the
# flops of the neighbouring units, which hang on the same clock tree. Layout
# times each corner in a mode of its own and gives clk_io the latency of the
# tree at that corner, so port paths are not padded for hold against an edge
# that no real neighbour has.
create_clock -name clk_io -period $clock_period
create_clock -name clk_through -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io clk_through}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_io clk_through}]

set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set is_block [expr {[llength [get_cells -quiet u_rst_sync*]] > 0}]
set data_inputs [delete_from_list [all_inputs] [list $clock_port $reset_port]]

# Inputs and outputs at the common split. For hold, a unit may take an input
# to change 20 ps after the edge at the earliest, and every output must hold
# that long. A flop's output meets that at the fast corner, so the receiving
# unit pads the paths that need more, such as those into a macro's inputs with
# their 50 ps hold time.
set_input_delay -clock clk_io -max $port_split $data_inputs
set_input_delay -clock clk_io -min $port_hold $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

set_output_delay -clock clk_io -max [expr {$clock_period - $port_split}] [all_outputs]
set_output_delay -clock clk_io -min [expr {-$port_hold}] [all_outputs]
set_load $output_load [all_outputs]

# core reset
if {$is_block} {
  # rst_n is asynchronous and only clears the reset synchronizer. Its two flops
  # release the core reset on clk, and that release is timed as recovery at
  # every flop that the core reset clears.
  set_false_path -from $reset_port
  set timed_inputs $data_inputs
} else {
  # A unit's rst_n comes from the synchronizer's flop, like any other port
  # between units, so its release is timed as recovery and removal.
  set_input_delay -clock clk_io -max $port_split $reset_port
  set_input_delay -clock clk_io -min $port_hold $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
  set timed_inputs [concat $data_inputs $reset_port]
}

# Port groups as {input delay, output delay, inputs, outputs}. The default
# group comes last and keeps what the others leave.
set group_inputs $timed_inputs
set group_outputs [all_outputs]
set port_groups {}
proc take_ports {patterns} {
  upvar group_inputs inputs group_outputs outputs
  set taken_inputs [get_ports -quiet -filter "direction == input" $patterns]
  set taken_outputs [get_ports -quiet -filter "direction == output" $patterns]
  set inputs [delete_from_list $inputs $taken_inputs]
  set outputs [delete_from_list $outputs $taken_outputs]
  return [list $taken_inputs $taken_outputs]
}
foreach {pattern split} $late_ports {
  lappend port_groups [list $split [expr {$clock_period - $split}] {*}[take_ports $pattern]]
}
lappend port_groups [list $external_delay $external_delay {*}[take_ports $external_ports]]
lappend port_groups \
    [list $whole_block_delay $whole_block_delay {*}[take_ports $whole_block_ports]]
lappend port_groups [list $port_split [expr {$clock_period - $port_split}] $group_inputs $group_outputs]

foreach group [lrange $port_groups 0 end-1] {
  lassign $group input_delay output_delay inputs outputs
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk_io -max $input_delay $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_io -max $output_delay $outputs
  }
}

# Paths from an input straight to an output: ready signals that answer a valid
# or an address in the same cycle, operands on their way to the ALU, selects
# from settled configuration, the reset of the register port and the pool's
# user events. Registering them would move a handshake or a result by a cycle.
# The two port delays on clk_io already fill the cycle, so a split budget
# leaves no time for the logic between them. These paths are therefore false
# on clk_io and timed on clk_through alone, with the earlier port delays, and
# the whole-block synthesis times the chains that they form across units end
# to end. clk_through times no path that starts or ends at a register.
foreach group $port_groups {
  lassign $group input_delay output_delay inputs outputs
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_through -add_delay \
        -max [expr {min($output_delay, $through_delay)}] $outputs
    set_output_delay -clock clk_through -add_delay -min [expr {-$port_hold}] $outputs
  }
}
set_input_delay -clock clk_through -add_delay -max $through_delay $timed_inputs
set_input_delay -clock clk_through -add_delay -min $port_hold $timed_inputs
set_false_path -from [get_clocks clk_io] -to [get_clocks clk_io]
set_false_path -from [get_clocks {clk clk_io}] -to [get_clocks clk_through]
set_false_path -from [get_clocks clk_through] -to [get_clocks {clk clk_io}]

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
