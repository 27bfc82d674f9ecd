# Slack by corner for make pnr-report: setup and hold at the slow and the fast corner. Each
# section holds the endpoint table of report_checks, worst first, between its two marker lines.
# The negative sections list every endpoint that fails setup, for the total negative slack.
proc fk_corner_section { file title arguments } {
  set channel [open $file a]
  puts $channel "section $title"
  close $channel
  report_checks -format end -endpoint_path_count 1 -sort_by_slack {*}$arguments >> $file
  set channel [open $file a]
  puts $channel "end $title"
  close $channel
}

set fk_report $::env(REPORTS_DIR)/6_corners.rpt
file delete $fk_report
foreach corner {WC BC} {
  fk_corner_section $fk_report "setup $corner worst" \
    [list -path_delay max -corner $corner -group_path_count 1]
  fk_corner_section $fk_report "setup $corner negative" \
    [list -path_delay max -corner $corner -group_path_count 1000000 -slack_max 0]
  fk_corner_section $fk_report "hold $corner worst" \
    [list -path_delay min -corner $corner -group_path_count 1]
}

# signal nets of two or more pins that have no wire
set fk_unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr fk_unrouted
  }
}
set channel [open $fk_report a]
puts $channel "unrouted nets $fk_unrouted"
close $channel
