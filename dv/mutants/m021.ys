# m021 against the unmutated Bloom lookups
#
# The widened loop reads table 4 of each class. For classes 0 and 1 that table
# number belongs to hash 0 of the next class, whose later assignment wins. For
# class 2 it is table 12, which no command selects, and the induction shows
# that read_table_r never holds it while read_r is set. The tables are black
# boxes because the mutant does not touch them. The proof runs in the small
# build, and the loop bounds are the same in the large one. run.sh runs it from
# the mutant's folder, which holds the unmutated copy in gold/ and the mutant
# in rtl/.

# Read both copies
read_slang -D SYNTHESIS -D THR_SMALL --blackboxed-module thr_ram_1p gold/thr_pkg.sv gold/matcher/thr_matcher_pkg.sv gold/prim/thr_ram_1p.sv gold/matcher/thr_matcher_bloom.sv --top thr_matcher_bloom
prep -top thr_matcher_bloom
rename thr_matcher_bloom gold
design -stash gold
read_slang -D SYNTHESIS -D THR_SMALL --blackboxed-module thr_ram_1p rtl/thr_pkg.sv rtl/matcher/thr_matcher_pkg.sv rtl/prim/thr_ram_1p.sv rtl/matcher/thr_matcher_bloom.sv --top thr_matcher_bloom
prep -top thr_matcher_bloom
rename thr_matcher_bloom gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Prove every matched signal equal, registers by induction over three cycles
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
