[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang --ignore-assertions plw_pkg.sv plw_ram_pkg.sv plw_macro_1r1w_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv plw_ram_1r1w_macro.sv plw_ram_1r1w.sv plw_skip_ctrl_bank.sv plw_skip_ctrl_history.sv plw_skip_ctrl_inflight.sv plw_skip_ctrl_report.sv plw_skip_ctrl.sv --top plw_skip_ctrl
read_slang -D FORMAL plw_pkg.sv plw_skip_ctrl_formal.sv --top plw_skip_ctrl_formal
prep -top plw_skip_ctrl_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_ram_pkg.sv
../../rtl/macros/plw_macro_1r1w_model.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/plw_ram_1r1w_macro.sv
../../rtl/plw_ram_1r1w.sv
../../rtl/plw_skip_ctrl_bank.sv
../../rtl/plw_skip_ctrl_history.sv
../../rtl/plw_skip_ctrl_inflight.sv
../../rtl/plw_skip_ctrl_report.sv
../../rtl/plw_skip_ctrl.sv
plw_skip_ctrl_formal.sv
