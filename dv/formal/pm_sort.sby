[tasks]
list2
list4
product2
product4

[options]
mode prove
list2: depth 4
list4: depth 4
product2: depth 4
product4: depth 4

[engines]
smtbmc bitwuzla

[script]
list2: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort -G LIST_MAX=2
list4: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort -G LIST_MAX=4
product2: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
product4: read_slang --ignore-assertions plw_pkg.sv plw_dec_pkg.sv plw_pm_sort.sv --top plw_pm_sort
list2: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_MAX=2
list4: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_MAX=4
product2: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=2
product4: read_slang -D FORMAL plw_pkg.sv plw_dec_pkg.sv plw_pm_sort_formal.sv --top plw_pm_sort_formal -G LIST_SIZE=4
prep -top plw_pm_sort_formal

[files]
../../rtl/plw_pkg.sv
../../rtl/plw_dec_pkg.sv
../../rtl/plw_pm_sort.sv
plw_pm_sort_formal.sv
