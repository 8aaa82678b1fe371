# Sign-off lines for the layout table: worst setup, hold, recovery and removal
# slack at each corner after extraction, each with its worst path, and the
# signal nets left without a routed wire
set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]

# The reset release is signed off by these checks, so a run without them fails
if {!$::sta_recovery_removal_checks_enabled} {
  puts $report_file "recovery and removal checks disabled"
  close $report_file
  error "pnr_corners: recovery and removal checks are disabled"
}

# Asynchronous pins driven by a timed net, such as rst_n's clears. A tied set
# pin has no arrival and no slack.
set async_pins 0
foreach pin [all_registers -async_pins] {
  if {[get_property $pin slack_max] ne "INF"} {
    incr async_pins
  }
}
puts $report_file "asynchronous pins $async_pins"

# OpenSTA keeps recovery and removal in a path group of their own, so the
# worst path of each group is classified by its check
proc worst_paths {corner min_max} {
  set worst [dict create]
  foreach path [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 -endpoint_path_count 1] {
    set role [$path check_role]
    if {$role in {recovery removal}} {
      set check $role
    } elseif {$min_max eq "max"} {
      set check setup
    } else {
      set check hold
    }
    set slack [get_property $path slack]
    if {![dict exists $worst $check] || $slack < [lindex [dict get $worst $check] 0]} {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      dict set worst $check [list $slack $start $end]
    }
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  set worst [dict merge [worst_paths $corner max] [worst_paths $corner min]]
  set figures {}
  foreach check {setup hold recovery removal} {
    if {[dict exists $worst $check]} {
      lappend figures $check [format %.2f [lindex [dict get $worst $check] 0]]
    } else {
      lappend figures $check none
    }
  }
  puts $report_file "corner $corner $figures"
  dict for {check path} $worst {
    puts $report_file [format "path %s %s %.2f %s %s" $corner $check {*}$path]
  }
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
