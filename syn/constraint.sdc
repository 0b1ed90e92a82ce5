# Plaster-WUS timing constraints (ASAP7 time unit: ps)

# 368.64 MHz
set clk_period 2712.67
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Each decoder core's clock is core_clock through the library clock gate of its
# g_core[c].u_clock_gate. It neither divides nor inverts, so it needs no generated clock, and clock tree synthesis
# balances its sinks with the free-running ones.

# Port clock of the neighbouring units
# A unit's ports connect inside plw_top to flops on the same balanced tree as the unit's own
# flops. Time them against a virtual clock whose source latency spans the unit's own clock
# tree, early at its shortest and late at its longest insertion delay, which
# syn/pnr_latency.tcl sets once the tree is built. Before the tree both clocks are ideal.
create_clock -name port_clock -period $clk_period
set_clock_uncertainty 50 [get_clocks {core_clock port_clock}]

# Port budgets: maximum delays leave 60 % of the cycle inside the block
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.4}] -clock port_clock $non_clock_inputs
set_input_delay -min 20 -clock port_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock port_clock [all_outputs]
set_output_delay -min 20 -clock port_clock [all_outputs]

# Set the block's reset pin false only in plw_top, where it is asynchronous and released
# through the synchronizer. A unit's rst_ni is driven by that synchronizer's flop, so it
# keeps the input budget and recovery and removal are timed on every flop.
if {[current_design] eq "plw_top"} {
  set_false_path -from [get_ports rst_ni]
}
