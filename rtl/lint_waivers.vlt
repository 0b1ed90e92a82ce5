`verilator_config
// The clock gate holds the one intended latch of the design.
lint_off -rule LATCH -file "*rtl/plw_clock_gate.sv"
// Concurrent assertions sample the reset in their disable condition, which Verilator reports as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
// The generated polar table package exports every table of its generator; not every build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/plw_polar_tables_pkg.sv"
