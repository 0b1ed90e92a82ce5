[tasks]
depth8
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth8: read_slang --ignore-assertions plw_pkg.sv plw_regs_queue.sv --top plw_regs_queue -G DEPTH=8
depth4: read_slang --ignore-assertions plw_pkg.sv plw_regs_queue.sv --top plw_regs_queue -G DEPTH=4
depth3: read_slang --ignore-assertions plw_pkg.sv plw_regs_queue.sv --top plw_regs_queue -G DEPTH=3
depth4: read_slang -D FORMAL plw_pkg.sv plw_regs_queue_formal.sv --top plw_regs_queue_formal -G DEPTH=4
depth3: read_slang -D FORMAL plw_pkg.sv plw_regs_queue_formal.sv --top plw_regs_queue_formal -G DEPTH=3
depth8: read_slang -D FORMAL plw_pkg.sv plw_regs_queue_formal.sv --top plw_regs_queue_formal -G DEPTH=8
prep -top plw_regs_queue_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_regs_queue.sv
plw_regs_queue_formal.sv
