+define+THR_SMALL
+incdir+rtl
rtl/thr_pkg.sv
rtl/prim/thr_ram_1p.sv
rtl/prim/thr_ram_1r1w.sv
rtl/prim/thr_fifo.sv
rtl/prim/thr_skid.sv
rtl/prim/thr_past_valid.sv
rtl/parser/thr_parser_extract.sv
rtl/parser/thr_parser_realign.sv
rtl/parser/thr_parser.sv
rtl/classifier/thr_classifier_pkg.sv
rtl/classifier/thr_classifier_addr.sv
rtl/classifier/thr_classifier_range.sv
rtl/classifier/thr_classifier_class.sv
rtl/classifier/thr_classifier.sv
rtl/flow/thr_flow_pkg.sv
rtl/flow/thr_flow_hash.sv
rtl/flow/thr_flow_lookup.sv
rtl/flow/thr_flow_fill.sv
rtl/flow/thr_flow_writeback.sv
rtl/flow/thr_flow_resolve.sv
rtl/flow/thr_flow.sv
rtl/matcher/thr_matcher_pkg.sv
rtl/matcher/thr_matcher_tail.sv
rtl/matcher/thr_matcher_feed.sv
rtl/matcher/thr_matcher_short.sv
rtl/matcher/thr_matcher_hash.sv
rtl/matcher/thr_matcher_bloom.sv
rtl/matcher/thr_matcher_vector.sv
rtl/matcher/thr_matcher_builder.sv
rtl/matcher/thr_matcher.sv
rtl/verifier/thr_verifier_pkg.sv
rtl/verifier/thr_verifier_queue.sv
rtl/verifier/thr_verifier_hash.sv
rtl/verifier/thr_verifier_store.sv
rtl/verifier/thr_verifier_compare.sv
rtl/verifier/thr_verifier_lane.sv
rtl/verifier/thr_verifier_merge.sv
rtl/verifier/thr_verifier.sv
rtl/correlator/thr_correlator_pkg.sv
rtl/correlator/thr_correlator_short.sv
rtl/correlator/thr_correlator_filter.sv
rtl/correlator/thr_correlator_walker.sv
rtl/correlator/thr_correlator_rules.sv
rtl/correlator/thr_correlator_verdict.sv
rtl/correlator/thr_correlator.sv
rtl/egress/thr_egress.sv
rtl/control/thr_control_counters.sv
rtl/control/thr_control.sv
rtl/thr_top.sv
