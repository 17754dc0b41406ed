# Top-level synthesis

# Read the settings passed by the make rule
# Only the parameters and the kept modules may be empty, because some units
# have no parameters and most runs flatten the design.
proc setting {name} {
  global env
  if {![info exists env($name)] || $env($name) eq ""} {
    puts stderr "synth: $name is not set"
    exit 1
  }
  return $env($name)
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILELIST]
set out_dir [setting SYNTH_DIR]
set sdc [setting SYNTH_SDC]
set cell_libs [setting SYNTH_CELL_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set macros [setting SYNTH_MACROS]
set lefs [setting SYNTH_LEFS]
set dont_use [setting SYNTH_DONT_USE]
set defines [setting SYNTH_DEFINES]
set parameters [expr {[info exists env(SYNTH_PARAMETERS)] ? $env(SYNTH_PARAMETERS) : ""}]
set blackboxes [expr {[info exists env(SYNTH_BLACKBOXES)] ? $env(SYNTH_BLACKBOXES) : ""}]
set keep_modules [expr {[info exists env(SYNTH_KEEP_MODULES)] ? $env(SYNTH_KEEP_MODULES) : ""}]
set threads [setting SYNTH_THREADS]
set flop_array_bits [setting SYNTH_FLOP_ARRAY_BITS]
set margin_ps [setting SYNTH_MARGIN_PS]

# Split a file list into include folders and sources
set includes {}
set sources {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  if {[string match "+incdir+*" $line]} {
    foreach folder [split [string range $line 8 end] "+"] {
      if {$folder ne ""} { lappend includes $folder }
    }
  } else {
    lappend sources $line
  }
}
close $list_handle

# Libraries
# The cell libraries come first because the first library sets the units, and
# the macro libraries are in nanoseconds.
puts "synth: reading [llength $cell_libs] cell and [llength $macro_libs] macro libraries"
set_thread_count $threads
read_liberty -dont_use $dont_use {*}$cell_libs
read_liberty {*}$macro_libs
read_lef {*}$lefs

# Kept modules
# Each kept module is built where it stands but keeps the ports of its text,
# and nothing crosses its border, so that its netlist can be proved alone
# against its own RTL.
if {$keep_modules ne ""} {
  puts "synth: keeping the modules $keep_modules"
  set_keep_hierarchy -in_place {*}$keep_modules
}

# Sources
set rtl_options [list -top $top]
foreach folder $includes { lappend rtl_options -include $folder }
foreach name $defines { lappend rtl_options -define $name }
foreach value $parameters { lappend rtl_options -parameter $value }

# Modules kept as black boxes, named by their parameters, for a proof that
# compares only the logic around them
foreach name $blackboxes { lappend rtl_options -blackbox $name }
if {[llength $blackboxes] > 0} { lappend rtl_options -boxes_by_parameters }
puts "synth: reading [llength $sources] sources of $top ($parameters)"
read_rtl {*}$rtl_options {*}$sources

# Design rules
# Registers keep their polarity so that the netlist can be proved against the
# RTL later.
set_reset_inputs rst_ni
set_memory_limit $flop_array_bits
set_design_rules -same_polarity

# Constraints and build
read_sdc $sdc
puts "synth: building the netlist"
synthesize -stages $out_dir/stages

# Netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_checks -path_count 200000 -slack_max 0 -format end > $out_dir/endpoints.rpt
report_checks -path_count 40 > $out_dir/paths.rpt
report_estimate -path_count 20 > $out_dir/estimate.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.rpt

report_checks -path_count 400000 -slack_max $margin_ps -format end > $out_dir/margins_end.rpt

# Stop on a missing report
proc fail {message} {
  puts stderr "synth: $message"
  exit 1
}

foreach name {results endpoints paths estimate cells memories design_rules margins_end} {
  set path $out_dir/$name.rpt
  if {![file exists $path]} { fail "$path was not written" }
}
foreach name {results paths estimate cells} {
  if {[file size $out_dir/$name.rpt] == 0} { fail "$out_dir/$name.rpt is empty" }
}

# Read an endpoint list
# Every line must name an endpoint and its slack, so that a change in the
# report format cannot pass as a clean result. An empty list is the single
# line "no path is found".
proc read_endpoints {path} {
  set endpoints {}
  set handle [open $path r]
  set lines [lsearch -all -inline -not -exact [split [read $handle] "\n"] ""]
  close $handle
  if {$lines eq [list "no path is found"]} {
    return $endpoints
  }
  foreach line $lines {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+),} $line -> endpoint slack]} {
      fail "unparsed line in $path: $line"
    }
    lappend endpoints $endpoint $slack
  }
  return $endpoints
}

# Name the register group of an endpoint
# Endpoints are grouped by register name without bit indexes, so that each
# group names one pipeline stage of a unit.
proc endpoint_group {endpoint} {
  regsub -all {\[[0-9]+\]} [lindex [split $endpoint "\$"] 0] {[*]} group
  return $group
}

# Worst path of each failing register group
set groups {}
set failing 0
foreach {endpoint slack} [read_endpoints $out_dir/endpoints.rpt] {
  if {$slack >= 0} continue
  incr failing
  set group [endpoint_group $endpoint]
  if {![dict exists $groups $group]} { dict set groups $group $endpoint }
}
set worst [worst_slack -max]
if {($worst < 0) != ($failing > 0)} {
  fail "worst slack $worst ps disagrees with $failing failing endpoints"
}
set group_report $out_dir/groups.rpt
set group_handle [open $group_report w]
puts $group_handle "Failing endpoints: $failing in [dict size $groups] register groups"
close $group_handle
set group_index 0
dict for {group endpoint} $groups {
  if {[incr group_index] > 20} break
  set group_handle [open $group_report a]
  puts $group_handle "\nGroup $group_index: $group"
  close $group_handle
  report_checks -to $endpoint >> $group_report
}

# Margin of each register group
# Groups within the margin are listed worst first, with the worst slack of
# each unit below them.
set group_slack {}
set unit_slack {}
foreach {endpoint slack} [read_endpoints $out_dir/margins_end.rpt] {
  set group [endpoint_group $endpoint]
  set unit [expr {[string first . $group] < 0 ? "ports" : [lindex [split $group .] 0]}]
  if {![dict exists $group_slack $group] || $slack < [dict get $group_slack $group]} {
    dict set group_slack $group $slack
  }
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
  }
}
set margin_handle [open $out_dir/margins.rpt w]
puts $margin_handle "Register groups with less than $margin_ps ps of setup slack"
foreach {group slack} [lsort -stride 2 -index 1 -real [dict get $group_slack]] {
  puts $margin_handle [format "%10.1f  %s" $slack $group]
}
puts $margin_handle "\nWorst setup slack of each unit below $margin_ps ps"
foreach {unit slack} [lsort -stride 2 -index 1 -real [dict get $unit_slack]] {
  puts $margin_handle [format "%10.1f  %s" $slack $unit]
}
close $margin_handle

# Summary
set cells [get_cells -hierarchical *]
set macro_count 0
set macro_lines {}
foreach macro $macros {
  set count [llength [get_cells -hierarchical -quiet -filter "ref_name == $macro" *]]
  incr macro_count $count
  lappend macro_lines [format "%-30s %d" "macros $macro" $count]
}
set flops [expr {[llength [all_registers -cells]] - $macro_count}]
set estimate_handle [open $out_dir/estimate.rpt r]
set estimate_text [read $estimate_handle]
close $estimate_handle
if {![regexp {slack (-?[0-9.]+)} $estimate_text -> estimate_slack]} {
  fail "no slack in $out_dir/estimate.rpt"
}

set lines {}
lappend lines [format "%-30s %s" "clock period (ps)" [get_property [get_clocks clk] period]]
lappend lines [format "%-30s %.1f" "worst setup slack (ps)" $worst]
lappend lines [format "%-30s %.1f" "total negative slack (ps)" [total_negative_slack -max]]
lappend lines [format "%-30s %d" "failing endpoints" $failing]
lappend lines [format "%-30s %s" "estimated slack, layout (ps)" $estimate_slack]
lappend lines [format "%-30s %d" "cells, macros included" [llength $cells]]
lappend lines [format "%-30s %d" "flip-flops" $flops]
lappend lines {*}$macro_lines
set summary_handle [open $out_dir/summary.txt w]
puts $summary_handle [join $lines "\n"]
close $summary_handle
puts [join $lines "\n"]
