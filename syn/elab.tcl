yosys -import

set top $::env(ELAB_TOP)
set reports $::env(ELAB_REPORTS)
set lists {}
foreach list $::env(ELAB_LISTS) {
  lappend lists -f $list
}

# READ
read_slang --top $top {*}$lists
hierarchy -check -top $top

# PROCESSES
# Every latch fails the run, intended or not, so a latch must be written as a flop.
tee -o $reports/proc.rpt proc
set proc_file [open $reports/proc.rpt r]
set proc_report [read $proc_file]
close $proc_file
if {[string match "*Latch inferred*" $proc_report]} {
  error "latch inferred in $top, see $reports/proc.rpt"
}
tee -o $reports/latch.rpt select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*

# CHECKS
flatten
opt_clean
tee -o $reports/check.rpt check -assert

# The slang front end drives an unassigned bit with a constant X, which check does not
# report. The RTL assigns no X to a signal, so an X bit in a module-level connection marks
# an undriven bit. X in cell ports is left alone, as out-of-range selects produce it.
write_rtlil $reports/design.il
set design_file [open $reports/design.il r]
set undriven 0
set undriven_report [open $reports/undriven.rpt w]
while {[gets $design_file line] >= 0} {
  if {[regexp {^  connect .*[0-9]+'[01xz]*[xz]} $line]} {
    puts $undriven_report $line
    incr undriven
  }
}
close $design_file
puts $undriven_report "$undriven connections with undriven bits"
close $undriven_report
if {$undriven > 0} {
  error "$undriven connections with undriven bits in $top, see $reports/undriven.rpt"
}
set check_file [open $reports/check.rpt r]
set check_report [read $check_file]
close $check_file
if {![string match "*Found and reported 0 problems*" $check_report]} {
  error "no clean check report for $top, see $reports/check.rpt"
}

tee -o $reports/stat.rpt stat
puts "ELAB PASSED $top"
