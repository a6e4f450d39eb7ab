source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set path_count 10
set summary_file $::env(REPORTS_DIR)/synth_summary.txt
set timing_file $::env(REPORTS_DIR)/synth_timing.rpt
set violation_file $::env(REPORTS_DIR)/synth_violations.txt
file delete -force $summary_file $timing_file $violation_file

# The reset tree is buffered only at placement, so recovery and removal are left to layout
# and this run times data pins only.
set sta_recovery_removal_checks_enabled 0

# CELLS AND AREA
set block [ord::get_db_block]
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
if {$cell_count == 0} {
  error "no standard cells in $::env(DESIGN_NAME)"
}

# CONSTRAINT CHECK
# Every input but the clock needs an input delay and every output an output delay, and
# check_setup names the ports that lack one.
set setup_file $::env(REPORTS_DIR)/synth_check_setup.rpt
check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock -loops > $setup_file
set setup_size [file size $setup_file]

# WORST PATHS
set path_ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1 -unique_paths_to_endpoint]
if {[llength $path_ends] == 0} {
  error "no constrained setup path in $::env(DESIGN_NAME)"
}

proc logic_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] == "output"} {
      incr levels
    }
  }
  # The launching register or macro output is not a logic level.
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr levels -1
  }
  return $levels
}

# Path ends are read before any report, which frees them.
set worst_slack [get_property [lindex $path_ends 0] slack]
set path_lines {}
foreach path_end $path_ends {
  lappend path_lines [format "%9.1f %6d  %s -> %s" [get_property $path_end slack] \
    [logic_levels $path_end] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
set total_negative [sta::total_negative_slack -corner $corner -max]
set violations [sta::endpoint_violation_count max]

# VIOLATING ENDPOINTS
# Every violating endpoint is listed with the worst path to it, so that the failures can be
# grouped by unit.
set violation_lines {}
if {$violations > 0} {
  foreach path_end [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
    -group_path_count $violations -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0] {
    lappend violation_lines [format "%9.1f %6d  %s -> %s" [get_property $path_end slack] \
      [logic_levels $path_end] [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
set violation_report [open $violation_file w]
puts $violation_report [format "%9s %6s  %s" slack levels "startpoint -> endpoint"]
if {[llength $violation_lines] > 0} {
  puts $violation_report [join $violation_lines "\n"]
}
close $violation_report

# REPORTS
report_checks -path_delay max -corner $corner -group_path_count $path_count \
  -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout cap slew} \
  -digits 1 > $timing_file

set summary [open $summary_file w]
puts $summary "design $::env(DESIGN_NAME)"
if {[info exists ::env(SYNTH_PARTS)] && $::env(SYNTH_PARTS) ne ""} {
  puts $summary "netlist bottom-up, the top with its parts as black boxes stitched with one run per part"
  puts $summary "parts $::env(SYNTH_PARTS)"
} else {
  puts $summary "netlist one run"
}
puts $summary "corner $corner"
puts $summary [format "clock period %.0f ps" [get_property [get_clocks clk] period]]
puts $summary "standard cells $cell_count"
puts $summary [format "standard cell area %.1f um2" $cell_area]
puts $summary "macros $macro_count"
puts $summary [format "macro area %.1f um2" $macro_area]
puts $summary [format "worst setup slack %.1f ps" $worst_slack]
puts $summary [format "total negative slack %.1f ps" $total_negative]
puts $summary "violating endpoints $violations"
puts $summary ""
puts $summary [format "%9s %6s  %s" slack levels "startpoint -> endpoint"]
puts $summary [join $path_lines "\n"]
close $summary

if {$setup_size > 0} {
  error "constraint check failed for $::env(DESIGN_NAME), see $setup_file"
}
