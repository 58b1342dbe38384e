# CLOCK ARRIVAL RANGE
# Earliest and latest arrival of the rising edge of clk at a sink of its tree,
# register or SRAM macro, in ps, with the pins: {early early_pin late late_pin}.
# The engine has no inverted clock, so a section other than rise -> rise and
# fall -> fall would mean sinks that this range leaves out.
proc clock_arrival_range {corner} {
  sta::redirect_string_begin
  report_clock_latency -corner $corner -clock clk -digits 3
  set text [sta::redirect_string_end]
  set section ""
  set range {}
  foreach line [split $text "\n"] {
    if {[regexp {^(rise|fall) -> (rise|fall)} $line section]} {
      if {$section ni {"rise -> rise" "fall -> fall"}} {
        error "clock latency of clk at $corner has a section $section"
      }
      continue
    }
    if {$section ne "rise -> rise"} {
      continue
    }
    if {[regexp {^\s*(-?[\d.]+)\s+network latency (\S+)$} $line -> latency pin]} {
      lappend range $latency $pin
    }
  }
  if {[llength $range] != 4} {
    error "no clock arrival range of clk at $corner"
  }
  return $range
}

proc clock_pin {name} {
  set pin [get_pins [string map {[ \\[ ] \\]} $name]]
  if {$pin eq ""} {
    error "no pin $name"
  }
  return $pin
}

# PORT DELAYS
# The port delays of the present constraints, read back with write_sdc: a
# list of {direction bound delay port reference_pin}, the pin empty where the
# delay counts from the clock itself. Every delay line must parse.
proc port_delay_lines {} {
  set file [file join $::env(OBJECTS_DIR) port_delays.sdc]
  write_sdc -no_timestamp $file
  set lines {}
  set sdc [open $file]
  while {[gets $sdc line] >= 0} {
    if {![regexp {^set_(input|output)_delay\s} $line]} {
      continue
    }
    if {![regexp {^set_(input|output)_delay\s+(-?[\d.]+)\s+(.*)\[get_ports \{([^\}]*)\}\]\s*$} \
        $line -> direction delay options port]} {
      close $sdc
      error "cannot read the port delay: $line"
    }
    if {[regexp {\-rise|\-fall|\-clock_fall} $options]} {
      close $sdc
      error "a port delay by edge is not handled: $line"
    }
    set pin ""
    regexp {\-reference_pin \[get_pins \{([^\}]*)\}\]} $options -> pin
    set bounds {}
    foreach bound {min max} {
      if {[string first "-$bound" $options] >= 0} {
        lappend bounds $bound
      }
    }
    if {$bounds eq {}} {
      set bounds {min max}
    }
    foreach bound $bounds {
      lappend lines [list $direction $bound $delay $port $pin]
    }
  }
  close $sdc
  file delete $file
  return $lines
}

# The delays as a dictionary from {direction bound delay} to their ports. A
# port must have one delay for each bound.
proc port_delays {} {
  set groups [dict create]
  set seen [dict create]
  foreach line [port_delay_lines] {
    lassign $line direction bound delay port
    set key [list $direction $bound $port]
    if {[dict exists $seen $key]} {
      if {[dict get $seen $key] != $delay} {
        error "$direction $port has two $bound delays"
      }
      continue
    }
    dict set seen $key $delay
    dict lappend groups [list $direction $bound $delay] $port
  }
  if {[dict size $groups] == 0} {
    error "the constraints hold no port delay"
  }
  return $groups
}

# A neighbour on this clock distribution can be clocked as early as the
# engine's earliest sink and as late as its latest one. Hold meets the earliest
# neighbour at an input and the latest at an output, setup the other way round.
proc neighbour_is_early {direction bound} {
  return [expr {($direction eq "input") == ($bound eq "min")}]
}

# FLOW CONSTRAINTS
# Each port delay counts from the arrival of clk at the earliest or the
# latest sink of every corner. The pins are propagated like any other, so each
# corner times its own tree, and where the pins of two corners differ the
# worse delay holds. The delays are read back to see that every port has
# exactly the delays it was given.
proc reference_ports_to_tree {corners} {
  set groups [port_delays]
  set expected {}
  set add {}
  foreach corner $corners {
    lassign [clock_arrival_range $corner] early early_pin late late_pin
    puts "port delays at $corner count from $early_pin ($early ps) and $late_pin ($late ps)"
    dict for {key ports} $groups {
      lassign $key direction bound delay
      set pin [expr {[neighbour_is_early $direction $bound] ? $early_pin : $late_pin}]
      set_${direction}_delay -clock clk -$bound -reference_pin [clock_pin $pin] {*}$add $delay \
        [get_ports $ports]
      foreach port $ports {
        lappend expected [list $direction $bound $delay $port $pin]
      }
    }
    set add {-add_delay}
  }
  set written [lsort -unique [port_delay_lines]]
  set expected [lsort -unique $expected]
  if {$written ne $expected} {
    error "the port delays read back differ from those set on the tree"
  }
}

# SIGN-OFF OF THE PORTS
# The sign-off check times the ports on their own against an ideal
# neighbour clock that arrives, at this corner only, between the earliest and
# the latest sink of the tree. It does not rely on the flow's constraints.
proc time_ports_at_corner {corner groups} {
  lassign [clock_arrival_range $corner] early early_pin late late_pin
  set_clock_latency -source -early $early [get_clocks clk_io]
  set_clock_latency -source -late $late [get_clocks clk_io]
  dict for {key ports} $groups {
    lassign $key direction bound delay
    set_${direction}_delay -clock clk_io -$bound $delay [get_ports $ports]
  }
  return [list $early $late]
}
