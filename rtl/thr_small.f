+define+THR_SMALL
+incdir+rtl
rtl/thr_pkg.sv
rtl/prim/thr_ram_1p.sv
rtl/prim/thr_ram_1r1w.sv
rtl/prim/thr_fifo.sv
rtl/prim/thr_skid.sv
