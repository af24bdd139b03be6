# Synthesis of one top with gatesyn
#
#   gatesyn tools/syn.tcl TOP FILE_LIST SDC OUT_DIR [INSTANCE:MODULE ..]
#
# SYNTH_LIBS lists the Liberty files (standard cells first, since the first sets
# the units), SYNTH_DONT_USE the barred cells and SYNTH_THREADS the threads.
# Each INSTANCE:MODULE pair names a unit that keeps its own hierarchy and gets
# its own area and path reports.

lassign $argv top file_list sdc out_dir
set units [lrange $argv 4 end]
file mkdir $out_dir

# libraries
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
}

# sources: the build's file list, with the macros mapped
set defines [list -define ERM_MACROS]
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set word [string trim [regsub {//.*$} $line ""]]
  if {$word eq ""} {
    continue
  }
  if {[string match "+define+*" $word]} {
    foreach name [lrange [split $word "+"] 2 end] {
      if {$name ne ""} {
        lappend defines -define $name
      }
    }
  } else {
    lappend sources $word
  }
}
close $list_file
read_rtl -top $top -ignore_assertions {*}$defines $sources

# Registers keep their polarity so that the equivalence checker can pair them.
set_design_rules -same_polarity
set_reset_inputs rst_n
foreach unit $units {
  set_keep_hierarchy [lindex [split $unit :] 1]
}

read_sdc $sdc

synthesize -stages $out_dir/stages

# reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -from [all_inputs] -to [all_outputs] -path_count 2000 -format end > $out_dir/io_paths.txt
report_checks -from [all_inputs] -to [all_outputs] -path_count 5 > $out_dir/io_worst.txt
report_checks -to [all_registers -async_pins] -path_count 5 > $out_dir/reset.txt

# Summary in plain words for the report script. The estimate times the netlist
# as layout will see it, with buffered nets and a clock tree, while the ideal
# slack takes wires by fan-out before any repair.
proc area_of {cells} {
  set total 0.0
  foreach cell $cells {
    set total [expr {$total + [get_property $cell area]}]
  }
  return $total
}

set summary [open $out_dir/summary.txt w]
set cells [get_cells *]
puts $summary "top $top"
puts $summary "cells [llength $cells]"
puts $summary "registers [llength [all_registers]]"
puts $summary "macros [llength [get_cells -quiet -filter is_macro==true *]]"
puts $summary [format "area %.1f" [area_of $cells]]
set slack [worst_slack -max]
puts $summary [format "slack_ideal %s" [expr {$slack >= 1e29 ? "none" : [format %.1f $slack]}]]

set estimate [open $out_dir/estimate.txt]
set paths {}
foreach line [split [read $estimate] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> start end path_slack]} {
    lappend paths [list $path_slack $start $end]
  }
}
close $estimate
set paths [lsort -real -index 0 $paths]
if {[llength $paths] == 0} {
  puts $summary "slack_estimate none"
} else {
  puts $summary [format "slack_estimate %.1f" [lindex $paths 0 0]]
}
foreach path $paths {
  puts $summary [format "path %.1f %s %s" {*}$path]
}

# release of the reset, as recovery at the asynchronous pins
set reset_report [open $out_dir/reset.txt]
if {[regexp {slack (-?[0-9.]+)} [read $reset_report] -> reset_slack]} {
  puts $summary [format "slack_reset %.1f" $reset_slack]
} else {
  puts $summary "slack_reset none"
}
close $reset_report

# per unit: size in the block and the worst ideal paths that end in it
foreach unit $units {
  lassign [split $unit :] instance module
  set unit_cells [get_cells -quiet $instance/*]
  puts $summary [format "unit %s %s %d %.1f" $module $instance [llength $unit_cells] [area_of $unit_cells]]
  if {[llength $unit_cells] > 0} {
    report_checks -path_count 5 -to $unit_cells > $out_dir/unit_$module.txt
  }
}
close $summary

write_netlist $out_dir/netlist.v
