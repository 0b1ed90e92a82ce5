`verilator_config
// The clock gate holds the one intended latch of the design.
lint_off -rule LATCH -file "*rtl/plw_clock_gate.sv"
// Concurrent assertions sample the reset in their disable condition, which Verilator reports as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
