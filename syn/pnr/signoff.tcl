set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    set total 0.0
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    foreach end $ends {
      set total [expr {$total + [$end slack]}]
    }
    foreach end [find_timing_paths -path_delay $delay -corner $corner] {
      set slack [$end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $report "$corner $check unconstrained"
    } else {
      # Slacks come in seconds and are written in picoseconds.
      puts $report [format "%s %s worst %.1f total %.1f endpoints %d" $corner $check \
        [expr {$worst * 1e12}] [expr {$total * 1e12}] [llength $ends]]
    }
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire has not been routed.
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
puts $report "unrouted $unrouted"
close $report
