[tasks]
list2
list4
list8

[options]
mode prove
list2: depth 6
list4: depth 6
list8: depth 6

[engines]
list2: smtbmc bitwuzla
list4: smtbmc bitwuzla
list8: smtbmc bitwuzla

[script]
read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
list2: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=2
list4: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=4
list8: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=8
prep -top plw_pm_sort_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_dec_pkg.sv
../../rtl/plw_pm_sort.sv
plw_pm_sort_formal.sv
