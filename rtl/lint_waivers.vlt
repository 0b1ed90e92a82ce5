`verilator_config
// The clock gate holds the one intended latch of the design.
lint_off -rule LATCH -file "*rtl/plw_clock_gate.sv"
// Concurrent assertions sample the reset in their disable condition, which Verilator reports as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
// The generated polar table package exports every table of its generator; not every build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/plw_polar_tables_pkg.sv"
// With LIST_MAX below 8, the event to the CRC check keeps the package's eight path entries. The decoder fills only its own paths and leaves the rest zero, and a parent index is always below LIST_MAX.
lint_off -rule WIDTHEXPAND -file "*rtl/plw_list_dec.sv" -match "*VARREF 'node_bits' generates*"
lint_off -rule WIDTHTRUNC -file "*rtl/plw_crc_check.sv" -match "*Bit extraction of var*requires 1 bit index, not 3 bits*"
