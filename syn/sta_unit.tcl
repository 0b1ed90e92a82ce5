# Unit timing at the slow corner

set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)

# Read libraries and netlist
puts "== $unit: read libraries"
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_liberty $out/ram_macros.lib
read_verilog $out/netlist.v
link_design $unit

# Stop if any instance is left without a timing model
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {[get_lib_cells -quiet */$ref] eq ""} {
    error "$unit: instance [get_full_name $cell] of $ref has no timing model"
  }
}

# Apply the block constraints to the unit ports
puts "== $unit: constraints"
read_sdc $::env(SYNTH_SDC)

# Leave the reset input to the placed design. Before placement it reaches every
# flop of the unit through one unbuffered net, whose slew makes its paths meaningless.
set_false_path -from [get_ports rst_ni]

# Report setup timing
puts "== $unit: report"
set fields {slew cap input_pins fanout}
report_checks -path_delay max -group_path_count 1 -fields $fields -digits 1 > $out/timing.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end > $out/endpoints.rpt
set macros [get_cells -quiet -hierarchical -filter "ref_name=~plw_ram_*_macro_*"]
set internal_from [all_registers -clock_pins]
set internal_to [all_registers -data_pins]
foreach pin [get_pins -quiet -of_objects $macros] {
  if {[string match */clk_i [get_full_name $pin]]} {
    lappend internal_from $pin
  } elseif {[get_property $pin direction] eq "input"} {
    lappend internal_to $pin
  }
}
report_checks -path_delay max -from $internal_from -to $internal_to -fields $fields -digits 1 > $out/internal.rpt
report_worst_slack -max -digits 1 > $out/worst_slack.txt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt
puts "== $unit: worst slack [sta::format_time [sta::worst_slack_cmd max] 1]"
