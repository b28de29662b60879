# Elaboration checks

set tops [split [string trim $::env(THR_TOPS)]]
set top_args {}
foreach top $tops {
  lappend top_args --top $top
}

# Read the build. The matcher unrolls nested loops over entries, offsets and bits,
# past the default limit of the front end.
yosys read_slang -D SYNTHESIS --unroll-limit 1000000 -f $::env(THR_FILELIST) {*}$top_args
if {[llength $tops] == 1} {
  yosys hierarchy -check -top [lindex $tops 0]
}

# Lower processes and reject latches
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Report loops, undriven and multiply driven nets. Unused wires are removed first,
# because check is slow on the full netlist and an unused wire drives nothing.
yosys opt_clean
yosys check -assert
yosys stat
