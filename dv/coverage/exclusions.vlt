// Coverage exclusions, each with its reason on the line above it
`verilator_config

// pick_plan is a constant function that chooses the macro shape while the design is
// elaborated, so the simulation never executes it
coverage_off -file "*rtl/prim/thr_ram_1p.sv" -lines 48-84

// pick_plan is a constant function that chooses the macro shape while the design is
// elaborated, so the simulation never executes it
coverage_off -file "*rtl/prim/thr_ram_1r1w.sv" -lines 53-89
