# Flow cache entries: one per index, kept while pinned, read after write-back
#
# Checks every trace of 16 cycles from reset (abc bmc3, bounded) with four
# cache entries, 3-bit context indices, two packets in flight and two
# write-back tags in use.

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D THR_FORMAL thr_pkg.sv thr_flow_pkg.sv thr_flow_lookup.sv thr_flow_lookup_check.sv --top thr_flow_lookup_check
prep -top thr_flow_lookup_check
memory_map
opt -full

[files]
rtl/thr_pkg.sv
rtl/flow/thr_flow_pkg.sv
rtl/flow/thr_flow_lookup.sv
dv/formal/thr_flow_lookup_check.sv
