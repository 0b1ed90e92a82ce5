[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_list_dec_sched.sv plw_list_dec_bank.sv plw_list_dec_fg.sv plw_list_dec_leaf.sv plw_list_dec_psum.sv plw_list_dec_paths.sv plw_list_dec.sv --top plw_list_dec
cutpoint plw_list_dec/w:node_bit_count
expose plw_list_dec/w:instr_valid plw_list_dec/w:instr_ready plw_list_dec/w:instr plw_list_dec/w:state_q plw_list_dec/w:phase_q plw_list_dec/w:split_q plw_list_dec/w:split_end_q plw_list_dec/w:instr_q plw_list_dec/w:n_log2_q plw_list_dec/w:list_size_q plw_list_dec/w:root_q
read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_list_dec_step_formal.sv --top plw_list_dec_step_formal
prep -top plw_list_dec_step_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_dec_pkg.sv
../../rtl/plw_list_dec_sched.sv
../../rtl/plw_list_dec_bank.sv
../../rtl/plw_list_dec_fg.sv
../../rtl/plw_list_dec_leaf.sv
../../rtl/plw_list_dec_psum.sv
../../rtl/plw_list_dec_paths.sv
../../rtl/plw_list_dec.sv
plw_list_dec_step_formal.sv
