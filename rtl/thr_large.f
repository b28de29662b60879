+incdir+rtl
rtl/thr_pkg.sv
rtl/prim/thr_ram_1p.sv
rtl/prim/thr_ram_1r1w.sv
rtl/prim/thr_fifo.sv
rtl/prim/thr_skid.sv
rtl/parser/thr_parser_extract.sv
rtl/parser/thr_parser_realign.sv
rtl/parser/thr_parser.sv
rtl/classifier/thr_classifier_pkg.sv
rtl/classifier/thr_classifier_addr.sv
rtl/classifier/thr_classifier_range.sv
rtl/classifier/thr_classifier_class.sv
rtl/classifier/thr_classifier.sv
rtl/flow/thr_flow.sv
rtl/matcher/thr_matcher.sv
rtl/verifier/thr_verifier.sv
rtl/correlator/thr_correlator.sv
rtl/egress/thr_egress.sv
rtl/control/thr_control.sv
rtl/thr_top.sv
