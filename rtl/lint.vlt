`verilator_config

// The package holds constants for every unit, so a build that does not
// contain every unit leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/thr_pkg.sv"
