# Timing repair of unit layouts

source [file join [file dirname [info script]] pnr_latency.tcl]

# Repair with the flow's own step, allowing as many buffers as there are instances, and run
# it again from the larger design when it stops at that limit. The flow's default of 20 % is
# too low for a unit whose inputs mostly go straight to flops (plw_descramble has more input
# bits than flops), because each such input can need a hold buffer.
proc plw_repair {args} {
  for {set attempt 1} {1} {incr attempt} {
    if {![catch {orfs_repair_timing_helper -max_buffer_percent 100 {*}$args} message]} {
      return
    }
    if {$attempt == 3 || ![string match "*RSZ-0060*" $message]} {
      error $message
    }
    puts "Buffer limit reached, repairing again from [llength [get_cells *]] instances"
  }
}

# Repair hold with the library's hold buffers allowed, and keep them out of every other step.
# The platform excludes every fractional-drive cell, which leaves a chain of BUFx2 at about
# 15 ps each at the fast corner, while an HB4xp67 gives about 35 ps for 40 % more area.
proc plw_repair_hold {args} {
  set hold_cells [get_lib_cells -quiet {*/HB*xp67_ASAP7_75t_*}]
  if {[llength $hold_cells] == 0} {
    error "timing repair: no hold buffer cell in the libraries"
  }
  unset_dont_use $hold_cells
  set failed [catch {plw_repair -hold {*}$args} message]
  set_dont_use $hold_cells
  if {$failed} {
    error $message
  }
}

# Return whether the unit asks for a second hold repair after global routing
proc plw_global_route_hold_repair {} {
  if {![info exists ::env(PLW_GLOBAL_ROUTE_HOLD_REPAIR)]} {
    return 0
  }
  set value $::env(PLW_GLOBAL_ROUTE_HOLD_REPAIR)
  if {$value ni {0 1}} {
    error "timing repair: PLW_GLOBAL_ROUTE_HOLD_REPAIR must be 0 or 1, not '$value'"
  }
  return $value
}

# Once the clock tree exists, repair setup with the port clock at the slow corner's span, then
# hold with the ports timed at clock pins of the tree. An SDC latency is the same at every
# corner, and a span of both corners at once would time a hold check between the fast
# corner's shortest and the slow corner's longest insertion delay, which no die sees.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    set setup_only [expr {[lsearch -exact $args -setup] >= 0}]
    if {[lsearch -exact $args -hold] >= 0} {
      error "timing repair: a hold-only repair is not expected"
    }
    if {![get_property [get_clocks core_clock] is_propagated]} {
      plw_repair {*}$args
      return
    }

    # Repair setup at the slow corner's span
    plw_set_corner_port_latency WC
    set setup_args [lsearch -all -inline -not -exact $args -setup]
    plw_repair -setup {*}$setup_args
    if {$setup_only} {
      return
    }

    # Repair hold at pins of the fast corner's shortest and longest insertion delay, or at
    # the pins of an earlier repair, whose delays cannot be moved
    lassign [plw_port_clock_delays] lines input_pin output_pin
    lassign [plw_core_latency_pins BC] early shortest_pin late longest_pin
    lassign [plw_core_latency_pins WC] - slow_shortest_pin - slow_longest_pin
    if {$input_pin eq ""} {
      set input_pin $shortest_pin
      set output_pin $longest_pin
    }
    puts [format "Hold repair: inputs launched at %s, outputs captured at %s" $input_pin $output_pin]
    puts [format "Hold repair: shortest delay at %s (BC %.1f ps, WC at %s), longest at %s (BC %.1f ps, WC at %s)" \
      $shortest_pin $early $slow_shortest_pin $longest_pin $late $slow_longest_pin]
    plw_reference_port_delays $lines $input_pin $output_pin
    set failed [catch {plw_repair_hold {*}$setup_args} message]
    plw_restore_port_delays $lines $input_pin $output_pin
    if {$failed} {
      error $message
    }

    # Repair hold once more on the global-route wires of a unit that opts in, with the ports
    # at the fast corner's span as the routed timing sees them. The wire to a clock pin at the
    # end of the tree is missing from the estimate at clock tree synthesis. The span is set
    # for both analyses, because a hold check captures at the late latency of the maximum
    # one, so the setup checks of this step see the fast span too.
    if {[plw_global_route_hold_repair] && [grt::have_routes]} {
      puts "Hold repair on the global-route wires, ports at the fast corner's span"
      plw_set_corner_port_latency BC
      set failed [catch {plw_repair_hold {*}$setup_args} message]
      plw_set_corner_port_latency WC
      if {$failed} {
        error $message
      }
    }
  }
}
