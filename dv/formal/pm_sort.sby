[tasks]
list2
list4
product2
product4
list8
rank_order
rank_count

[options]
mode prove
list2: depth 4
list4: depth 4
product2: depth 4
product4: depth 4
list8: depth 4
rank_order: depth 3
rank_count: depth 3

[engines]
smtbmc bitwuzla

[script]
list2: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort -G LIST_MAX=2
list4: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort -G LIST_MAX=4
product2: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
product4: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
list8: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
rank_order: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
rank_count: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
expose plw_pm_sort/compare_valid_q plw_pm_sort/compare_cand_valid_q plw_pm_sort/compare_metric_q plw_pm_sort/before_q plw_pm_sort/rank
rank_count: cutpoint plw_pm_sort/before_d
list2: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_MAX=2
list4: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_MAX=4
product2: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=2
product4: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=4
list8: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G PART=1
rank_order: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G PART=2
rank_count: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G PART=3
prep -top plw_pm_sort_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_dec_pkg.sv
../../rtl/plw_pm_sort.sv
plw_pm_sort_formal.sv
