# m022 against the unmutated payload feed
#
# The widened loop of the rebuild beat writes end_valid at offset BEAT_BYTES,
# outside the packed vector, and such a write is dropped. The proof covers the
# small build only. In the large build the matcher test kills this mutant (a
# missed tail candidate after a swap), so it is not equivalent there. run.sh
# runs it from the mutant's folder, which holds the unmutated copy in gold/ and
# the mutant in rtl/.

# Read both copies
read_slang -D SYNTHESIS -D THR_SMALL gold/thr_pkg.sv gold/matcher/thr_matcher_pkg.sv gold/matcher/thr_matcher_feed.sv --top thr_matcher_feed
prep -top thr_matcher_feed
rename thr_matcher_feed gold
design -stash gold
read_slang -D SYNTHESIS -D THR_SMALL rtl/thr_pkg.sv rtl/matcher/thr_matcher_pkg.sv rtl/matcher/thr_matcher_feed.sv --top thr_matcher_feed
prep -top thr_matcher_feed
rename thr_matcher_feed gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Prove every matched signal equal, registers by induction over three cycles
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
