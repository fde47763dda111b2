# CORNER SLACK
# The flow's own summary gives the worst slack over all corners, so each corner is written here.
set summary [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set paths_file $::env(REPORTS_DIR)/6_corner_paths.rpt
close [open $paths_file w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $min_max -corner $corner -sort_by_slack] 0]
    if { $path == "" } {
      puts $summary "slack $corner $check none"
    } else {
      puts $summary "slack $corner $check [sta::format_time [$path slack] 1]"
    }
    report_checks -path_delay $min_max -corner $corner -group_path_count 5 -sort_by_slack \
      -fields {fanout} -format full >> $paths_file
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire after detailed routing is counted as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [$net getITermCount] + [$net getBTermCount] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

close $summary
