# Per-corner slack and routed-net count after the flow's final report

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

# Slack
# Setup and hold are taken per corner, because the flow's own report gives the
# worst over both corners only.
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $path_delay -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $report "corner $corner $check worst slack none"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "corner %s %s worst slack %.1f ps at %s" $corner $check \
      [get_property $path slack] [get_full_name [get_property $path endpoint]]]
  }
}

# Routed nets
# A signal net with more than one pin needs a wire.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "nets with two or more pins $nets, unrouted $unrouted"
close $report
