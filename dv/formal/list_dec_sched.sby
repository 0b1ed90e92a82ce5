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
read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_list_dec_sched.sv --top plw_list_dec_sched
expose plw_list_dec_sched/walk_q plw_list_dec_sched/stage_q plw_list_dec_sched/lo_q
read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_list_dec_sched_formal.sv --top plw_list_dec_sched_formal
prep -top plw_list_dec_sched_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_dec_pkg.sv
../../rtl/plw_list_dec_sched.sv
plw_list_dec_sched_formal.sv
