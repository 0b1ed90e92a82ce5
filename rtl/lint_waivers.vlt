`verilator_config
// The clock gate holds the one intended latch of the design.
lint_off -rule LATCH -file "*rtl/plw_clock_gate.sv"
