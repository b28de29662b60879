# Each read slot's data goes only into the cache entry that issued it
#
# Two read slots and four cache entries, with returns interleaved between the
# slots in any order. The prove task holds for every cycle (k-induction of
# length 2) with the invariants bound in thr_flow_fill_inv.sv. The cover task
# reaches a read that completes while the other slot is open.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D THR_FORMAL thr_pkg.sv thr_flow_pkg.sv thr_ram_1r1w.sv thr_fifo.sv thr_flow_fill.sv thr_flow_fill_check.sv thr_flow_fill_inv.sv --top thr_flow_fill_check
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
dv/formal/thr_flow_fill_inv.sv
