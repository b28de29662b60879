# Synthesis to ASAP7 cells

set top $::env(THR_TOP)
set out $::env(THR_OUT)
set libs [split [string trim $::env(THR_CELL_LIBS)]]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set period_ps 2353

# Read the cells for their pin directions, then the build with the macro
# models as black boxes
foreach lib $libs {
  yosys read_liberty -lib $lib
}
set models [lsort [glob syn/macros/*.sv]]
set blackbox_args {}
foreach model $models {
  lappend blackbox_args --blackboxed-module [file rootname [file tail $model]]
}
yosys read_slang -D SYNTHESIS -D THR_ASAP7 --unroll-limit 1000000 -f $::env(THR_FILELIST) {*}$models \
  --top $top {*}$blackbox_args --no-proc
yosys hierarchy -check -top $top

# Lower processes without proc_prune, which takes hours on the unrolled matcher
foreach step {proc_clean proc_rmdead proc_init proc_arst proc_rom proc_mux proc_dlatch proc_dff
  proc_memwr proc_clean opt_expr} {
  yosys $step
}

# Reduce to generic gates and flops. The steps are those of synth without
# its check and share passes, which run for hours on the flattened matcher.
foreach step {
  {flatten} {opt_expr} {opt_clean} {opt -nodffe -nosdff} {fsm} {opt} {wreduce} {peepopt}
  {opt_clean} {alumacc} {opt} {memory -nomap} {opt_clean} {opt -fast -full} {memory_map}
  {opt -full} {techmap} {opt -fast}
} {
  yosys {*}$step
}
yosys setundef -zero
yosys opt_clean

# Map flops and logic to the standard cells
set lib_args {}
set dont_use_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# Map the largest units without ABC's fraiging, sequential sweep and choice passes,
# because the default script does not finish within the run's time limit on half a
# million generic cells
set abc_args [list -D $period_ps -constr $out/abc.constr {*}$lib_args {*}$dont_use_args]
if {[info exists ::env(THR_ABC_FAST)]} {
  lappend abc_args -script "+strash;&get,-n;&nf,{D};&put;buffer;upsize,{D};dnsize,{D};stime,-p"
}
yosys abc {*}$abc_args

# Tie constants and name the flops after their outputs
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean
yosys splitnets
yosys rename -wire -suffix _reg t:DFF*
yosys check
yosys stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
