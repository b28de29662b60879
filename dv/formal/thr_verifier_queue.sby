# Candidate queue loses, duplicates and reorders nothing
#
# Both tasks prove the properties for every cycle (abc pdr, unbounded) on a
# queue of four 4-bit entries. The first holds them in flops, the second in RAM,
# which is how the 64-entry queue of the design is built.

[tasks]
flops
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang -D SYNTHESIS -D FORMAL -G RAM_MIN_DEPTH=32 thr_ram_1r1w.sv thr_fifo.sv thr_verifier_queue.sv thr_verifier_queue_check.sv --top thr_verifier_queue_check
ram: read_slang -D SYNTHESIS -D FORMAL -G RAM_MIN_DEPTH=4 thr_ram_1r1w.sv thr_fifo.sv thr_verifier_queue.sv thr_verifier_queue_check.sv --top thr_verifier_queue_check
prep -top thr_verifier_queue_check

[files]
rtl/prim/thr_ram_1r1w.sv
rtl/prim/thr_fifo.sv
rtl/verifier/thr_verifier_queue.sv
dv/formal/thr_verifier_queue_check.sv
