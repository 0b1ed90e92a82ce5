rtl/plw_pkg.sv
rtl/plw_polar_tables_pkg.sv
rtl/plw_sync.sv
rtl/plw_clock_gate.sv
rtl/plw_ram_1p.sv
rtl/plw_ram_1r1w.sv
rtl/plw_regs.sv
rtl/plw_cand_gen.sv
rtl/plw_skip_ctrl.sv
rtl/plw_llr_fetch.sv
rtl/plw_descramble.sv
rtl/plw_rate_recover.sv
rtl/plw_list_dec.sv
rtl/plw_dci_extract.sv
rtl/plw_report_wr.sv
rtl/plw_top.sv
