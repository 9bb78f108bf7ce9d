# Worst slack of every check kind at each corner of a routed unit, read by dv/tools/bly_pnr_check.py.
# The layout flow sources it after its final report, with the extracted parasitics and propagated
# clocks in place.
set sta_recovery_removal_checks_enabled 1
set handle [open [file join $::env(REPORTS_DIR) 6_signoff.txt] w]

proc worst {corner delay args} {
  set paths [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack {*}$args]
  if {[llength $paths] == 0} { return "none" }
  return [format "%.1f" [sta::time_sta_ui [[lindex $paths 0] slack]]]
}

# ROUTING
# A signal net that connects two pins or more and carries no wire is left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $handle "unrouted nets $unrouted"

# RESET CHECKS
# The recovery and removal checks are counted, so that a design whose clear pins went untimed shows
# a count of zero rather than a pass.
set async_ends [llength [find_timing_paths -path_delay max -path_group asynchronous \
  -group_path_count 1000000 -endpoint_path_count 1]]
puts $handle "recovery endpoints $async_ends"

foreach corner $::env(CORNERS) {
  puts $handle "$corner setup [worst $corner max]"
  puts $handle "$corner hold [worst $corner min]"
  puts $handle "$corner recovery [worst $corner max -path_group asynchronous]"
  puts $handle "$corner removal [worst $corner min -path_group asynchronous]"
}
close $handle
report_checks -path_delay max -path_group asynchronous -group_path_count 3
report_checks -path_delay min -path_group asynchronous -group_path_count 3
foreach corner $::env(CORNERS) { report_clock_latency -scenes $corner }
