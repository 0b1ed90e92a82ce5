[tasks]
dispatch2
merge2
merge2_deep
dispatch1
merge1
cover

[options]
dispatch2: mode prove
merge2: mode prove
merge2: depth 3
merge2_deep: mode prove
merge2_deep: depth 3
dispatch1: mode prove
merge1: mode prove
merge1: depth 3
cover: mode cover
cover: depth 24

[engines]
dispatch2: abc pdr
merge2: smtbmc yices
merge2_deep: smtbmc yices
dispatch1: abc pdr
merge1: smtbmc yices
cover: smtbmc yices

[script]
dispatch2: read_slang --ignore-assertions plw_pkg.sv plw_dec_dispatch.sv --top plw_dec_dispatch -G DEC_CORES=2 -G MERGE_DEPTH=2
merge2: read_slang --ignore-assertions plw_pkg.sv plw_dec_dispatch.sv --top plw_dec_dispatch -G DEC_CORES=2 -G MERGE_DEPTH=2
merge2_deep: read_slang --ignore-assertions plw_pkg.sv plw_dec_dispatch.sv --top plw_dec_dispatch -G DEC_CORES=2 -G MERGE_DEPTH=3
cover: read_slang --ignore-assertions plw_pkg.sv plw_dec_dispatch.sv --top plw_dec_dispatch -G DEC_CORES=2 -G MERGE_DEPTH=2
dispatch1: read_slang --ignore-assertions plw_pkg.sv plw_dec_dispatch.sv --top plw_dec_dispatch -G DEC_CORES=1 -G MERGE_DEPTH=2
merge1: read_slang --ignore-assertions plw_pkg.sv plw_dec_dispatch.sv --top plw_dec_dispatch -G DEC_CORES=1 -G MERGE_DEPTH=2
expose plw_dec_dispatch/w:next_q plw_dec_dispatch/w:ctx_bound_q plw_dec_dispatch/w:order_q plw_dec_dispatch/w:order_rd_q plw_dec_dispatch/w:order_wr_q plw_dec_dispatch/w:order_count_q plw_dec_dispatch/w:merge_q plw_dec_dispatch/w:merge_rd_q plw_dec_dispatch/w:merge_wr_q plw_dec_dispatch/w:merge_count_q
dispatch2: read_slang -D FORMAL plw_pkg.sv plw_dec_dispatch_formal.sv --top plw_dec_dispatch_formal -G DEC_CORES=2 -G MERGE_DEPTH=2 -G GROUP=1
merge2: read_slang -D FORMAL plw_pkg.sv plw_dec_dispatch_formal.sv --top plw_dec_dispatch_formal -G DEC_CORES=2 -G MERGE_DEPTH=2 -G GROUP=2
merge2_deep: read_slang -D FORMAL plw_pkg.sv plw_dec_dispatch_formal.sv --top plw_dec_dispatch_formal -G DEC_CORES=2 -G MERGE_DEPTH=3 -G GROUP=2
cover: read_slang -D FORMAL plw_pkg.sv plw_dec_dispatch_formal.sv --top plw_dec_dispatch_formal -G DEC_CORES=2 -G MERGE_DEPTH=2 -G GROUP=0
dispatch1: read_slang -D FORMAL plw_pkg.sv plw_dec_dispatch_formal.sv --top plw_dec_dispatch_formal -G DEC_CORES=1 -G MERGE_DEPTH=2 -G GROUP=1
merge1: read_slang -D FORMAL plw_pkg.sv plw_dec_dispatch_formal.sv --top plw_dec_dispatch_formal -G DEC_CORES=1 -G MERGE_DEPTH=2 -G GROUP=2
prep -top plw_dec_dispatch_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_dec_dispatch.sv
plw_dec_dispatch_formal.sv
