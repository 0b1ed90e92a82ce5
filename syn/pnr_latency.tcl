# Port clock latency for unit layouts

# Return the shortest and longest insertion delay of core_clock at one corner
proc plw_core_latency_span {corner} {
  # End the redirection before raising an error, or every later message is lost
  sta::redirect_string_begin
  set failed [catch {report_clock_latency -clocks core_clock -scenes $corner -digits 3} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error "port latency: no clock latency report at corner $corner: $message"
  }
  set shortest {}
  set longest {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      lappend shortest $low
      lappend longest $high
    }
  }
  if {[llength $shortest] == 0} {
    error "no core_clock latency at corner $corner in:\n$text"
  }
  return [list [tcl::mathfunc::min {*}$shortest] [tcl::mathfunc::max {*}$longest]]
}

# Give port_clock the span of the unit's own tree once the tree exists, for timing repair.
# OpenSTA takes the max values for a setup launch and a hold capture and the min values for
# a setup capture and a hold launch, so with the slow span as max and the fast span as min
# every corner sees the range from the fast corner's shortest to the slow corner's longest
# insertion delay. That is pessimistic for every check, which suits repair.
proc plw_set_port_latency {} {
  if {[llength [get_clocks -quiet port_clock]] != 1 || [llength [get_clocks -quiet core_clock]] != 1} {
    error "port latency: port_clock and core_clock must both exist"
  }
  if {![get_property [get_clocks core_clock] is_propagated]} {
    puts "Port clock latency: core_clock is ideal, so port_clock keeps zero latency"
    return
  }
  foreach {corner analysis} {WC max BC min} {
    if {[lsearch -exact $::env(CORNERS) $corner] < 0} {
      error "port latency: corner $corner is not in CORNERS ($::env(CORNERS))"
    }
    lassign [plw_core_latency_span $corner] early late
    set_clock_latency -source -$analysis -early $early [get_clocks port_clock]
    set_clock_latency -source -$analysis -late $late [get_clocks port_clock]
    puts [format "Port clock latency for %s analysis from corner %s: early %.1f ps, late %.1f ps" \
      $analysis $corner $early $late]
  }
}

# Give port_clock the span of one corner only, min and max alike, for the routed timing of
# that corner, because the neighbouring unit's flops sit at the same corner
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
