# Match records of one packet all leave before any of the next
#
# Five banks carry rules, more than a group takes, and the other banks are
# empty. The prove task holds for every cycle (k-induction of length 2) with the
# invariants bound in thr_correlator_match_inv.sv. The order is judged on two
# freely chosen rules of different packets, so it holds for every such pair.
# The packet-number step is judged while fewer than 32,768 packets have closed,
# because 16-bit packet numbers alias beyond that. The cover task reaches a
# record of the second packet and both watched records in order.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D THR_FORMAL thr_pkg.sv thr_correlator_pkg.sv thr_ram_1r1w.sv thr_fifo.sv thr_correlator_verdict.sv thr_correlator_match_check.sv thr_correlator_match_inv.sv --top thr_correlator_match_check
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
dv/formal/thr_correlator_match_inv.sv
