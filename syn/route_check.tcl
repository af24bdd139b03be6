# Count signal nets that the router left without wire, and check for opens
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}

set report [open $::env(REPORTS_DIR)/5_route_nets.rpt w]
puts $report "signal_nets $signal_nets"
puts $report "unrouted $unrouted"
puts $report "routed [design_is_routed -verbose]"
close $report
