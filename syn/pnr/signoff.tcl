set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# The port delays of the flow count from the sinks of the tree as it was
# before routing, so they are counted from the routed tree first.
source [file join [file dirname [info script]] port_clock.tcl]
reference_ports_to_tree $::env(CORNERS)

# Worst slack, total negative slack and negative endpoints of the paths that
# the options name, {} where none is timed. Slacks come in seconds.
proc slack_figures {args} {
  set worst ""
  set total 0.0
  set ends [find_timing_paths {*}$args -group_path_count 1000000 -endpoint_path_count 1 \
    -slack_max 0]
  foreach end $ends {
    set total [expr {$total + [$end slack]}]
  }
  foreach end [find_timing_paths {*}$args] {
    set slack [$end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return {}
  }
  return [list $worst $total [llength $ends]]
}

# SLACK BY CORNER
# Slacks are written in picoseconds.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set figures [slack_figures -path_delay $delay -corner $corner]
    if {$figures eq {}} {
      puts $report "$corner $check unconstrained"
    } else {
      lassign $figures worst total count
      puts $report [format "%s %s worst %.1f total %.1f endpoints %d" $corner $check \
        [expr {$worst * 1e12}] [expr {$total * 1e12}] $count]
    }
  }
}

# PORT SLACK
# Each corner times the ports alone against neighbours clocked between its
# earliest and its latest sink (port_clock.tcl).
set port_groups [port_delays]
foreach corner $::env(CORNERS) {
  lassign [time_ports_at_corner $corner $port_groups] early late
  puts $report [format "%s port clock early %.1f late %.1f" $corner $early $late]
  foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
    set side [expr {$direction eq "input" ? "-from" : "-to"}]
    foreach {check delay} {setup max hold min} {
      set figures [slack_figures $side $ports -path_delay $delay -corner $corner]
      if {$figures eq {}} {
        puts $report "$corner port $direction $check unconstrained"
      } else {
        lassign $figures worst total count
        puts $report [format "%s port %s %s worst %.1f endpoints %d" $corner $direction $check \
          [expr {$worst * 1e12}] $count]
      }
    }
  }
}

# CLOCK TREE LATENCY
# Earliest and latest arrival of the rising edge at a register clock pin.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -corner $corner -clock clk -digits 1
  set text [sta::redirect_string_end]
  set edge ""
  set latency ""
  foreach line [split $text "\n"] {
    if {[regexp {^(rise|fall) -> } $line -> edge]} {
      continue
    }
    if {$edge eq "rise" && [regexp {^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$} $line -> early late]} {
      set latency "min $early max $late"
      break
    }
  }
  if {$latency eq ""} {
    puts $report "$corner clock latency not found"
  } else {
    puts $report "$corner clock latency $latency"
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
