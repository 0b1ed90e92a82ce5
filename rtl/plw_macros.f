# Simulation models of the ASAP7 RAM macros, never synthesized
rtl/macros/plw_macro_1r1w_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
