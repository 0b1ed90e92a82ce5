# Slow-corner timing of the synthesized plw_top

set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)

# Read libraries and netlist
puts "== $top: read libraries"
foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
puts "== $top: read netlist"
read_verilog $::env(SYNTH_NETLIST)
link_design $top

# Stop if any leaf instance is left without a timing model
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {[get_lib_cells -quiet */$ref] eq ""} {
    error "$top: instance [get_full_name $cell] of $ref has no timing model"
  }
}

puts "== $top: constraints"
read_sdc $::env(SYNTH_SDC)

# Leave the paths of the synchronized reset to the placed design. Before
# placement it reaches about 10,000 flops and the decoder clock enable through
# one unbuffered net, whose slew makes every such path meaningless.
set reset_sources [get_cells -quiet -hierarchical {u_sync*stage_q*}]
if {[llength $reset_sources] == 0} {
  error "$top: reset synchronizer flops not found"
}
set_false_path -from $reset_sources

# Collect the macro pins, which all_registers does not return
set macros [get_cells -quiet -hierarchical -filter "ref_name=~fake*"]
set macro_clocks {}
set macro_inputs {}
foreach pin [get_pins -quiet -of_objects $macros] {
  if {[get_property $pin direction] ne "input"} {
    continue
  }
  if {[regexp {/(clk|rclk|wclk)$} [get_full_name $pin]]} {
    lappend macro_clocks $pin
  } else {
    lappend macro_inputs $pin
  }
}
set internal_from [concat [all_registers -clock_pins] $macro_clocks]
set internal_to [concat [all_registers -data_pins] $macro_inputs]

# Report every register bit and macro pin left without a clock
puts "== $top: check clocks"
check_setup -verbose -unconstrained_endpoints -no_clock > $out/check_setup.rpt

# Report setup timing
puts "== $top: report"
set fields {slew cap input_pins fanout}
report_checks -path_delay max -group_path_count 1 -fields $fields -digits 1 > $out/timing.rpt
report_checks -path_delay max -from $internal_from -to $internal_to -fields $fields -digits 1 > $out/internal.rpt
report_checks -path_delay max -from [all_inputs -no_clocks] -fields $fields -digits 1 > $out/input.rpt
report_checks -path_delay max -to [all_outputs] -fields $fields -digits 1 > $out/output.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end > $out/endpoints.rpt
report_checks -path_delay min -group_path_count 1 -fields $fields -digits 1 > $out/hold.rpt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt
puts "== $top: registers [llength [all_registers -cells]], macros [llength $macros]"
puts "== $top: worst setup slack [sta::format_time [sta::worst_slack_cmd max] 1]"
