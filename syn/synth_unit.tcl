# Unit synthesis on ASAP7

yosys -import

set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)
set libs $::env(SYNTH_LIBS)
set seq_lib $::env(SYNTH_SEQ_LIB)
set period $::env(SYNTH_PERIOD)
set dont_use {}
foreach pattern $::env(SYNTH_DONT_USE) {
  lappend dont_use -dont_use $pattern
}

# Map each submodule body once: replace every copy that elaborated identically
# to an earlier instance of the same module by that instance
proc module_body {module file} {
  yosys rename -enumerate =$module
  select =$module
  write_rtlil -selected $file
  select -clear
  set handle [open $file r]
  set lines {}
  foreach line [split [read $handle] "\n"] {
    if {![regexp {^\s*(#|autoidx|module |attribute \\(src|hdlname|top) )} $line]} {
      lappend lines $line
    }
  }
  close $handle
  return [join $lines "\n"]
}

proc merge_copies {out} {
  tee -q -o $out/modules.txt select -list-mod *
  set handle [open $out/modules.txt r]
  set modules [split [string trim [read $handle]] "\n"]
  close $handle
  set kept {}
  set merged 0
  foreach module [lsort $modules] {
    set module [string trim $module]
    if {![regexp {^([^$]+)\$} $module -> base]} {
      continue
    }
    set body [module_body $module $out/module.il]
    set match ""
    foreach {name text} [dict get [dict merge [dict create $base {}] $kept] $base] {
      if {$text eq $body} {
        set match $name
        break
      }
    }
    if {$match eq ""} {
      dict lappend kept $base $module $body
    } else {
      chtype -map $module $match
      yosys delete =$module
      incr merged
    }
  }
  file delete $out/module.il
  puts "merged $merged module copies"
}

# Read the cell interfaces so that checks see their pin directions
foreach lib $libs {
  read_liberty -lib -overwrite $lib
}

# Elaborate the unit
puts "== $unit: elaborate"
set files {}
foreach line [split [exec sed -e {s/#.*//} $::env(SYNTH_FILE_LIST)] "\n"] {
  if {[string trim $line] ne ""} {
    lappend files [string trim $line]
  }
}
read_slang --ignore-assertions --unroll-limit=65536 --keep-hierarchy --no-proc {*}$files --top $unit

# Lower processes without proc_prune, which takes minutes on the constant
# tables and only removes redundant assignments.
proc_clean
proc_rmdead
proc_init
proc_arst
proc_rom
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean
opt_expr -keepdc

# Replace every RAM wrapper instance with a numbered black box
tee -q -o $out/ram_modules.txt select -list-mod plw_ram_1r1w*
set index 0
set handle [open $out/ram_modules.txt r]
set ram_modules [split [string trim [read $handle]] "\n"]
close $handle
foreach module $ram_modules {
  set module [string trim $module]
  if {![regexp {^plw_ram_1r1w\$} $module]} {
    continue
  }
  set macro "plw_ram_1r1w_macro_$index"
  puts "== $unit: black box $module as $macro"
  yosys rename $module $macro
  chtype -map $module $macro
  blackbox $macro
  incr index
}
hierarchy -top $unit
if {$index > 0} {
  select =plw_ram_*_macro_*
} else {
  select -none
}
write_verilog -blackboxes -selected $out/ram_ports.v
select -clear

# Keep one copy of each submodule body, so ABC maps it once
merge_copies $out
hierarchy -top $unit

# Map to gates
puts "== $unit: synthesize"
# Run the coarse steps of synth without its check passes, which take tens of
# minutes on the unflattened constant tables. The mapped netlist is checked.
# The hierarchy is kept until the cells are mapped, so ABC maps one submodule
# at a time. A flat decoder is too large for ABC to finish within the limit.
hierarchy -check -top $unit
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean
synth -top $unit -noabc -run fine:check
opt -purge

# Record the generic gate count of every submodule
tee -q -o $out/generic_stat.txt stat

# Name each flop after the register bit it drives, so reports show RTL names
yosys rename -wire -suffix _reg {t:$_*DFF*}
dfflibmap -liberty $seq_lib {*}$dont_use
opt
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell $::env(SYNTH_DRIVER_CELL)"
puts $constr "set_load $::env(SYNTH_LOAD)"
close $constr
set abc_script {}
if {$::env(SYNTH_ABC_SCRIPT) ne ""} {
  set abc_script [list -script $::env(SYNTH_ABC_SCRIPT)]
}
abc {*}$abc_script -constr $out/abc.constr -D $period {*}$liberty_args {*}$dont_use
flatten
opt_clean
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets
opt_clean -purge
tee -q -o $out/check.txt check

# Write the netlist and the cell count
puts "== $unit: write netlist"
tee -q -o $out/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
