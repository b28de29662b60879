# Each read slot's data goes only into the cache entry that issued it
#
# Checks every trace of 13 cycles from reset (abc bmc3, bounded) with two
# read slots and four cache entries, returns interleaved between slots in any
# order. A whole read is written back by cycle 8 at the earliest, so this depth
# does not yet reach a read completing while the other slot is open.

[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D THR_FORMAL thr_pkg.sv thr_flow_pkg.sv thr_ram_1r1w.sv thr_fifo.sv thr_flow_fill.sv thr_flow_fill_check.sv --top thr_flow_fill_check
prep -top thr_flow_fill_check
memory_map
opt -full

[files]
rtl/thr_pkg.sv
rtl/flow/thr_flow_pkg.sv
rtl/prim/thr_ram_1r1w.sv
rtl/prim/thr_fifo.sv
rtl/flow/thr_flow_fill.sv
dv/formal/thr_flow_fill_check.sv
