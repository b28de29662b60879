# Match records of one packet all leave before any of the next
#
# Checks every trace of 15 cycles from reset (abc bmc3, bounded) with five
# banks carrying rules, more than a group takes, and the other banks empty.

[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D THR_FORMAL thr_pkg.sv thr_correlator_pkg.sv thr_ram_1r1w.sv thr_fifo.sv thr_correlator_verdict.sv thr_correlator_match_check.sv --top thr_correlator_match_check
prep -top thr_correlator_match_check
memory_map
opt -full

[files]
rtl/thr_pkg.sv
rtl/correlator/thr_correlator_pkg.sv
rtl/prim/thr_ram_1r1w.sv
rtl/prim/thr_fifo.sv
rtl/correlator/thr_correlator_verdict.sv
dv/formal/thr_correlator_match_check.sv
