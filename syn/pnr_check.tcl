source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set summary_file $::env(REPORTS_DIR)/pnr_summary.txt
set timing_file $::env(REPORTS_DIR)/pnr_timing.rpt
file delete -force $summary_file $timing_file
set_propagated_clock [all_clocks]

# CELLS
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macro_count
  } elseif {![is_physical_only_master $master] && [has_signal_pins $master]} {
    incr cell_count
  }
}

# UNROUTED NETS
# A signal net with two or more pins must carry a routed wire.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}

# ROUTER DRC
# The detailed router writes every violation left after its last iteration.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "no router DRC report $drc_file"
}
set drc_count 0
set drc [open $drc_file r]
while {[gets $drc line] >= 0} {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc_count
  }
}
close $drc

# CONSTRAINT CHECK
set setup_file $::env(REPORTS_DIR)/pnr_check_setup.rpt
check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock -loops > $setup_file
set setup_size [file size $setup_file]

# EXTRACTION
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

# SLACK PER CORNER
set slack_lines {}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1]
    if {[llength $path_ends] == 0} {
      error "no constrained $check path at $corner in $::env(DESIGN_NAME)"
    }
    lappend slack_lines [format "worst %s slack %s %.1f ps" $check $corner \
      [get_property [lindex $path_ends 0] slack]]
  }
  report_checks -path_delay min_max -corner $corner -group_path_count 3 \
    -fields {fanout cap slew} -digits 1 >> $timing_file
}

set summary [open $summary_file w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary [format "clock period %.0f ps" [get_property [get_clocks clk] period]]
puts $summary "standard cells $cell_count"
puts $summary "macros $macro_count"
puts $summary "unrouted nets $unrouted"
puts $summary "router drc violations $drc_count"
puts $summary "constraint check [expr {$setup_size == 0 ? "clean" : "failed"}]"
puts $summary [join $slack_lines "\n"]
close $summary
