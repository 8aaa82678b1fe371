# Sign-off lines for the layout table: worst setup and hold slack at each
# corner after extraction, and the signal nets left without a routed wire
set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report_file [format "corner %s setup %.2f hold %.2f" $corner $setup $hold]
}

# A net with two or more pins needs a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "unrouted nets $unrouted"
close $report_file
