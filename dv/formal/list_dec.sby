[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_list_dec_sched.sv plw_list_dec_bank.sv plw_list_dec_fg.sv plw_list_dec_leaf.sv plw_list_dec_psum.sv plw_list_dec_paths.sv plw_list_dec.sv --top plw_list_dec -G LIST_MAX=2
read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_list_dec_formal.sv --top plw_list_dec_formal
prep -top plw_list_dec_formal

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
plw_list_dec_formal.sv
