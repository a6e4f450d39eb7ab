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
tee -o $reports/stat.rpt stat

# The slang front end drives an unassigned bit with a constant X, which check does not
# report. The RTL assigns no X to a signal, so an X bit in a module-level connection marks
# an undriven bit. X in cell ports is left alone, as out-of-range selects produce it.
write_rtlil $reports/design.il
# grep reads the 300 MB design dump in under a second, where a Tcl loop takes half a minute.
# Its exit code 1 means no match, and any other failure stops the run.
set undriven_pattern {^  connect .*[0-9]+'[01xz]*[xz]}
if {[catch {exec grep -E -e $undriven_pattern $reports/design.il > $reports/undriven.rpt} grep_error grep_options]} {
  set grep_code [dict get $grep_options -errorcode]
  if {[lindex $grep_code 0] ne "CHILDSTATUS" || [lindex $grep_code 2] != 1} {
    error "grep failed on $reports/design.il: $grep_error"
  }
}
set undriven [string trim [exec wc -l < $reports/undriven.rpt]]
file delete $reports/design.il
if {$undriven > 0} {
  error "$undriven connections with undriven bits in $top, see $reports/undriven.rpt"
}
# check spends time quadratic in the width of a cell on its loop search, so the wide
# bitwise cells and flops are split into single-bit cells first. The split keeps every
# driver, user and bit-level path, so the check finds the same faults. Buffers, slices and
# concatenations are left alone, because simplemap turns them into plain connections.
simplemap r:WIDTH>=128 r:Y_WIDTH>=128 r:A_WIDTH>=128 r:B_WIDTH>=128 %u %u %u \
  t:\$pos t:\$buf t:\$slice t:\$concat %u %u %u %d
tee -o $reports/check.rpt check -assert
set check_file [open $reports/check.rpt r]
set check_report [read $check_file]
close $check_file
if {![string match "*Found and reported 0 problems*" $check_report]} {
  error "no clean check report for $top, see $reports/check.rpt"
}

puts "ELAB PASSED $top"
