rtl/plw_pkg.sv
rtl/plw_polar_tables_pkg.sv
rtl/plw_dec_pkg.sv
rtl/plw_rate_recover_pkg.sv
rtl/plw_sync.sv
rtl/plw_clock_gate.sv
rtl/plw_ram_pkg.sv
rtl/plw_ram_1r1w_macro.sv
rtl/plw_ram_1r1w.sv
rtl/plw_regs_shadow.sv
rtl/plw_regs_check.sv
rtl/plw_regs_queue.sv
rtl/plw_regs.sv
rtl/plw_cand_gen_rom_power.sv
rtl/plw_cand_gen_rom_span.sv
rtl/plw_cand_gen_rom_count.sv
rtl/plw_cand_gen_hash.sv
rtl/plw_cand_gen_mod.sv
rtl/plw_cand_gen_cce.sv
rtl/plw_cand_gen_enum.sv
rtl/plw_cand_gen_list.sv
rtl/plw_cand_gen.sv
rtl/plw_skip_ctrl_bank.sv
rtl/plw_skip_ctrl_history.sv
rtl/plw_skip_ctrl_inflight.sv
rtl/plw_skip_ctrl_report.sv
rtl/plw_skip_ctrl.sv
rtl/plw_llr_fetch_map.sv
rtl/plw_llr_fetch_walk.sv
rtl/plw_llr_fetch_pack.sv
rtl/plw_llr_fetch.sv
rtl/plw_descramble.sv
rtl/plw_rate_recover_rom_reliability.sv
rtl/plw_rate_recover_rom_rank.sv
rtl/plw_rate_recover_rom_pi.sv
rtl/plw_rate_recover_rom_subblock.sv
rtl/plw_rate_recover_params.sv
rtl/plw_rate_recover_accum.sv
rtl/plw_rate_recover_frozen.sv
rtl/plw_rate_recover_pi.sv
rtl/plw_rate_recover_copy.sv
rtl/plw_rate_recover.sv
rtl/plw_crc_rom.sv
rtl/plw_pm_sort.sv
rtl/plw_crc_check.sv
rtl/plw_list_dec_sched.sv
rtl/plw_list_dec_bank.sv
rtl/plw_list_dec_fg.sv
rtl/plw_list_dec_leaf.sv
rtl/plw_list_dec_psum.sv
rtl/plw_list_dec_paths.sv
rtl/plw_list_dec.sv
rtl/plw_dec_core.sv
rtl/plw_dec_dispatch.sv
rtl/plw_dci_extract_deint.sv
rtl/plw_dci_extract_queue.sv
rtl/plw_dci_extract.sv
rtl/plw_report_wr.sv
rtl/plw_top.sv
