# Layout figures for the report reader

set figures_file $::env(REPORTS_DIR)/6_figures.rpt

# Stop unless the reset pins are timed
# The worst setup and hold paths below then include the recovery and removal
# checks of every register and macro reset pin.
if {![info exists ::sta_recovery_removal_checks_enabled] || !$::sta_recovery_removal_checks_enabled} {
  utl::error FLW 731 "final report: recovery and removal checks are off"
}
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set physical_only [find_physical_only_masters]

# Count cells and their area
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

# Count signal nets that need a wire and have none
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

# Write the counts
set handle [open $figures_file w]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "cell area um2 %.1f" $cell_area]
puts $handle [format "macro area um2 %.1f" $macro_area]
puts $handle [format "die area um2 %.1f" $die_area]
puts $handle "routed nets $routed"
puts $handle "unrouted nets $unrouted"
close $handle

# Append the worst path of each kind at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $figures_file a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -digits 2 >> $figures_file
  }
}

# Append the worst hold path from an input port and to an output port at each corner
# The paths between registers hide the ports in the worst hold path of the block,
# so the ports are reported on their own.
foreach corner $::env(CORNERS) {
  foreach {ports selection} [list input [list -from [all_inputs -no_clocks]] output [list -to [all_outputs]]] {
    set handle [open $figures_file a]
    puts $handle "corner $corner $ports hold"
    close $handle
    report_checks -path_delay min -corner $corner {*}$selection -group_path_count 1 -digits 2 >> $figures_file
  }
}

# Write the latency of the clock tree at each corner
# The report gives the earliest and the latest clock pin of a register or
# macro, with the extracted wires of the final database.
set latency_file $::env(REPORTS_DIR)/6_clock_latency.rpt
close [open $latency_file w]
foreach corner $::env(CORNERS) {
  set handle [open $latency_file a]
  puts $handle "corner $corner"
  close $handle
  report_clock_latency -corner $corner -digits 1 >> $latency_file
}
