# Port clock latency for unit layouts

# Return the clock latency report of core_clock at one corner
proc plw_clock_latency_report {corner} {
  # End the redirection before raising an error, or every later message is lost
  sta::redirect_string_begin
  set failed [catch {report_clock_latency -clocks core_clock -scenes $corner -digits 3} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error "port latency: no clock latency report at corner $corner: $message"
  }

  # Keep the rising edge alone when every register of the unit uses it. The fall arrival at a
  # sink is up to tens of picoseconds later, and no neighbouring flop is clocked by it.
  if {[llength [all_registers -fall_clock core_clock]] > 0} {
    return $text
  }
  set rise [string first "rise -> rise" $text]
  set fall [string first "fall -> fall" $text]
  if {$rise < 0} {
    return $text
  }
  if {$fall > $rise} {
    return [string range $text $rise [expr {$fall - 1}]]
  }
  return [string range $text $rise end]
}

# Return the shortest and longest insertion delay of core_clock at one corner, each with
# the clock pin that sees it
proc plw_core_latency_pins {corner} {
  set text [plw_clock_latency_report $corner]

  # Tell the min column from the max column by where a lone value ends
  set shortest {}
  set longest {}
  foreach line [split $text "\n"] {
    set at [string first "network latency" $line]
    if {$at < 0} {
      continue
    }
    set pin [string trim [string range $line [expr {$at + 15}] end]]
    set prefix [string range $line 0 [expr {$at - 1}]]
    set values [regexp -all -inline {\S+} $prefix]
    foreach value $values {
      if {![string is double -strict $value]} {
        error "port latency: unexpected line at corner $corner: $line"
      }
    }
    if {[llength $values] == 2} {
      lappend shortest [list [lindex $values 0] $pin]
      lappend longest [list [lindex $values 1] $pin]
    } elseif {[string length [string trimright $prefix]] <= 8} {
      lappend shortest [list [lindex $values 0] $pin]
    } else {
      lappend longest [list [lindex $values 0] $pin]
    }
  }
  if {[llength $shortest] == 0 || [llength $longest] == 0} {
    error "no core_clock sink latency at corner $corner in:\n$text"
  }
  set shortest [lindex [lsort -real -index 0 $shortest] 0]
  set longest [lindex [lsort -real -index 0 $longest] end]
  return [list {*}$shortest {*}$longest]
}

# Return the shortest and longest insertion delay of core_clock at one corner
proc plw_core_latency_span {corner} {
  set text [plw_clock_latency_report $corner]
  set shortest {}
  set longest {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      lappend shortest $low
      lappend longest $high
    }
  }
  if {[llength $shortest] == 0} {
    if {[llength [all_registers]] == 0} {
      puts "Port clock latency: the unit has no flop, so its tree has no span"
      return {0 0}
    }
    error "no core_clock latency at corner $corner in:\n$text"
  }
  return [list [tcl::mathfunc::min {*}$shortest] [tcl::mathfunc::max {*}$longest]]
}

# Give port_clock the span of one corner only, min and max alike, because the neighbouring
# unit's flops sit at the same corner
proc plw_set_corner_port_latency {corner} {
  if {![get_property [get_clocks core_clock] is_propagated]} {
    puts "Port clock latency: core_clock is ideal, so port_clock keeps zero latency"
    return
  }
  lassign [plw_core_latency_span $corner] early late
  foreach analysis {min max} {
    set_clock_latency -source -$analysis -early $early [get_clocks port_clock]
    set_clock_latency -source -$analysis -late $late [get_clocks port_clock]
  }
  puts [format "Port clock latency at corner %s: early %.1f ps, late %.1f ps" $corner $early $late]
}

# Return the port delay commands that refer to port_clock, as write_sdc gives them, and the
# reference pins of an earlier hold repair, if any
proc plw_port_clock_delays {} {
  set file [file join $::env(RESULTS_DIR) plw_port_delays.sdc]
  write_sdc -no_timestamp -digits 4 $file
  set channel [open $file r]
  set lines {}
  set input_pin {}
  set output_pin {}
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^set_(input|output)_delay .*-clock \[get_clocks \{port_clock\}\]} $line]} {
      lappend lines $line
    } elseif {[regexp {^set_(input|output)_delay .*\{core_clock\}.* -reference_pin \[get_pins \{([^\}]*)\}\]} \
      $line -> direction pin]} {
      set ${direction}_pin $pin
    }
  }
  close $channel
  file delete $file
  if {[llength $lines] == 0} {
    error "port latency: no port delay refers to port_clock"
  }
  return [list $lines $input_pin $output_pin]
}

# Give every port a minimum delay against core_clock at a clock pin of the unit, lowered by
# a shift per direction, or, when idle, a value that never binds. OpenSTA keeps a removed
# delay with a reference pin in its tables and later crashes on it, so these delays are
# never removed once made, and they stay in the SDC of every later step. An added delay keeps
# the smaller minimum, so the idle value replaces the port's delays instead, and the port
# clock delays are set again after it.
proc plw_set_reference_delays {lines input_pin output_pin shifts active} {
  lassign $shifts input_shift output_shift
  foreach line $lines {
    set input [string match set_input_delay* $line]
    set pin [expr {$input ? $input_pin : $output_pin}]
    set value [lindex [split $line] 1]
    if {$active} {
      set value [expr {$value - ($input ? $input_shift : $output_shift)}]
    } else {
      set value 1e6
      set line [string map {" -add_delay" ""} $line]
    }
    regsub {^(\S+) \S+} $line "\\1 $value" line
    set line [string map {"{port_clock}" "{core_clock}"} $line]
    set at [string last " \[get_ports " $line]
    if {$at < 0} {
      error "port latency: no port list in: $line"
    }
    eval "[string range $line 0 $at]-reference_pin \[get_pins {$pin}\][string range $line $at end]"
  }
}

# Return the path with the least hold slack at one corner between the given ports and the
# flops, from them for inputs and to them for outputs
proc plw_worst_port_hold_path {corner direction ports} {
  set other [expr {$direction eq "from" ? "to" : "from"}]
  set worst {}
  foreach path [find_timing_paths -$direction $ports -$other [all_registers] -path_delay min \
    -corner $corner] {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  if {$worst eq ""} {
    error "port latency: no hold path $direction a port at corner $corner"
  }
  return $worst
}

# Time the ports at clock pins of the unit for hold repair. Inputs are launched at the pin
# with the shortest insertion delay and outputs captured at the pin with the longest, and
# the delay of a pin follows its corner. The maximum delays stay on the port clock, so that
# the setup checks that hold repair respects keep the slow corner's span.
#
# A pin launches and captures at its own early arrival and rising edge, while the span's late
# value is the latest arrival of either edge at any pin. The minimum delays of each direction
# are therefore lowered by the most that the pin's hold slack exceeds the span's on the
# worst port at either corner, so that repair is never more optimistic than the routed timing.
proc plw_reference_port_delays {lines input_pin output_pin} {
  set min_lines [lsearch -all -inline $lines "* -min *"]

  # Find the worst hold port of each direction at the fast corner, on paths through a flop,
  # because an input-to-output path takes the shift of both directions
  set samples {}
  foreach {direction ports point} [list from [all_inputs -no_clocks] startpoint \
    to [all_outputs] endpoint] {
    set path [plw_worst_port_hold_path BC $direction $ports]
    lappend samples $direction [get_full_name [get_property $path $point]]
  }

  # Measure both views of the sample ports at each corner
  foreach corner {WC BC} {
    plw_set_corner_port_latency $corner
    foreach {direction port} $samples {
      set path [plw_worst_port_hold_path $corner $direction [get_ports $port]]
      set span_slack($corner,$direction) [get_property $path slack]
    }
  }
  plw_set_corner_port_latency WC
  unset_input_delay -clock port_clock -min [all_inputs -no_clocks]
  unset_output_delay -clock port_clock -min [all_outputs]
  plw_set_reference_delays $min_lines $input_pin $output_pin {0 0} 1
  set shifts {}
  foreach {direction port} $samples {
    set shift 0.0
    foreach corner {WC BC} {
      set path [plw_worst_port_hold_path $corner $direction [get_ports $port]]
      set gap [expr {[get_property $path slack] - $span_slack($corner,$direction)}]
      set shift [expr {max($shift, $gap)}]
    }
    lappend shifts $shift
    puts [format "Hold repair: minimum delays %s %s lowered by %.1f ps" \
      [expr {$direction eq "from" ? "of inputs, sampled at" : "of outputs, sampled at"}] $port $shift]
  }

  # Lower the minimum delays, which an added delay takes because they are smaller
  plw_set_reference_delays $min_lines $input_pin $output_pin $shifts 1
}

# Put the port clock delays back and idle the reference delays
proc plw_restore_port_delays {lines input_pin output_pin} {
  plw_set_reference_delays [lsearch -all -inline $lines "* -min *"] $input_pin $output_pin {0 0} 0
  foreach line $lines {
    eval $line
  }
}
