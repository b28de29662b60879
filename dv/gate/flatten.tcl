# Unit netlist flattened into plain gates

set top $::env(THR_TOP)
set cells [split [string trim $::env(THR_CELLS)]]
set models [lsort [glob syn/macros/*.sv]]
set blackbox_args {}
foreach model $models {
  lappend blackbox_args --blackboxed-module [file rootname [file tail $model]]
}

# Read the netlist with the cell models, keeping the macros as black boxes. The models
# guard their shared primitives with macros, so the files are read as one unit.
yosys read_slang --single-unit $::env(THR_NETLIST) {*}$cells dv/gate/asap7_dff.v {*}$models \
  --top $top {*}$blackbox_args
yosys hierarchy -check -top $top

# Expand every cell. Any cell left over would be an unread model.
yosys flatten
yosys select -assert-none t:*_ASAP7_75t_*
yosys opt_clean -purge
yosys stat
yosys write_verilog -noattr $::env(THR_OUT)
