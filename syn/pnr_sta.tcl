# Routed timing at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the parasitics that the final report extracted
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no parasitics in $spef"
}
read_spef $spef
source [file join [file dirname [info script]] pnr_latency.tcl]

set reports $::env(REPORTS_DIR)
set figures [open $reports/7_corners.txt w]
set fields {slew cap input_pins fanout}
foreach corner $::env(CORNERS) {
  puts "== $::env(DESIGN_NAME): timing at corner $corner"
  plw_set_corner_port_latency $corner
  set setup_slack [sta::worst_slack -corner $corner -max]
  set setup_tns [sta::total_negative_slack -corner $corner -max]
  set hold_slack [sta::worst_slack -corner $corner -min]
  set hold_tns [sta::total_negative_slack -corner $corner -min]
  puts $figures [format "%s setup_slack %.1f setup_tns %.1f hold_slack %.1f hold_tns %.1f" \
    $corner $setup_slack $setup_tns $hold_slack $hold_tns]
  puts [format "%s setup slack %.1f ps, hold slack %.1f ps" $corner $setup_slack $hold_slack]

  # Report the worst paths and the clock skew of the corner
  report_checks -corner $corner -path_delay max -fields $fields -digits 1 \
    -format full_clock_expanded > $reports/7_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -fields $fields -digits 1 \
    -format full_clock_expanded > $reports/7_hold_$corner.rpt
  report_checks -corner $corner -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -format end > $reports/7_endpoints_$corner.rpt
  report_clock_skew -corner $corner -setup -digits 1 > $reports/7_skew_$corner.rpt
}

# Count the signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted $unrouted"

# Report slew, capacitance and fanout violations
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/7_drv.rpt
puts $figures [format "skew setup %.1f hold %.1f" [sta::worst_clock_skew -setup] \
  [sta::worst_clock_skew -hold]]
close $figures
puts "== $::env(DESIGN_NAME): corners done"
