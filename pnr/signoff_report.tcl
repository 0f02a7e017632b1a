# Worst slack per corner and unrouted nets, after extraction

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set paths_path $::env(REPORTS_DIR)/6_signoff_paths.rpt
set report [open $report_path w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup_ws %.1f hold_ws %.1f" $corner $setup $hold]
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report

file delete $paths_path
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 >> $paths_path
  report_checks -path_delay min -corner $corner -group_path_count 5 >> $paths_path
}
