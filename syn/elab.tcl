# Elaboration checks of one module

# Read one module with every other module of the design and every macro as a black
# box. Yosys's check pass does not finish on the flattened matcher in a CI run, so each
# module is checked on its own.
set top $::env(THR_TOP)
set models [lsort [glob syn/macros/*.sv]]
set box_args {}
foreach name [concat [split [string trim $::env(THR_MODULES)]] [lmap model $models {file rootname [file tail $model]}]] {
  if {$name ne $top} {
    lappend box_args --blackboxed-module $name
  }
}
yosys read_slang -D SYNTHESIS -D THR_ASAP7 --unroll-limit 1000000 -f $::env(THR_FILELIST) {*}$models \
  --top $top {*}$box_args --no-proc
yosys hierarchy -check -top $top

# Lower processes, leaving out proc_prune, which runs for hours on the matcher
foreach step {proc_clean proc_rmdead proc_init proc_arst proc_rom proc_mux proc_dlatch proc_dff
  proc_memwr proc_clean opt_expr} {
  yosys $step
}

# Reject latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Report loops, undriven and multiply driven nets. Unused wires are removed first,
# because an unused wire drives nothing.
yosys opt_clean
yosys check -assert
yosys stat
