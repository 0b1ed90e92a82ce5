# Plaster-WUS timing constraints (ASAP7 time unit: ps)

set clk_period 2713
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# The decoder clock is core_clock through the library clock gate of u_dec_clock_gate. It
# neither divides nor inverts, so it needs no generated clock, and clock tree synthesis
# balances its sinks with the free-running ones.

# Port budgets: maximum delays leave 60 % of the cycle inside the block
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock $non_clock_inputs
set_input_delay -min 20 -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock [all_outputs]
set_output_delay -min 20 -clock core_clock [all_outputs]

# Set the block's reset pin false only in plw_top, where it is asynchronous and released
# through the synchronizer. A unit's rst_ni is driven by that synchronizer's flop, so it
# keeps the input budget and recovery and removal are timed on every flop.
if {[current_design] eq "plw_top"} {
  set_false_path -from [get_ports rst_ni]
}
