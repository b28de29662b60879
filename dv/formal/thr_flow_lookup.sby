# Flow cache entries: one per index, kept while pinned, read after write-back
#
# Four cache entries, 3-bit context indices, two packets in flight and two
# write-back tags in use. The prove task holds for every cycle (k-induction of
# length 2) with the invariants bound in thr_flow_lookup_inv.sv. The cover task
# reaches a hit, an eviction and a read woken by its write-back.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D THR_FORMAL thr_pkg.sv thr_flow_pkg.sv thr_flow_lookup.sv thr_flow_lookup_check.sv thr_flow_lookup_inv.sv --top thr_flow_lookup_check
prep -top thr_flow_lookup_check
memory_map
opt -full

[files]
rtl/thr_pkg.sv
rtl/flow/thr_flow_pkg.sv
rtl/flow/thr_flow_lookup.sv
dv/formal/thr_flow_lookup_check.sv
dv/formal/thr_flow_lookup_inv.sv
