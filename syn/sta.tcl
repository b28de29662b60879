# Static timing at the slow corner

set top $::env(THR_TOP)
set out $::env(THR_OUT)

# Read the cells, the macros and the netlist
foreach lib [split [string trim $::env(THR_CELL_LIBS)]] {
  read_liberty $lib
}
foreach lib [split [string trim $::env(THR_MACRO_LIBS)]] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/thr_top.sdc

# Report setup per path group, then hold
puts "sta: $top setup"
report_checks -path_delay max -group_path_count 1 -format full -digits 1 > $out/setup.rpt
report_worst_slack -max -digits 1 > $out/summary.rpt
report_tns -digits 1 >> $out/summary.rpt
puts "sta: $top hold"
report_worst_slack -min -digits 1 >> $out/summary.rpt
report_checks -path_delay min -group_path_count 1 -format full -digits 1 > $out/hold.rpt
puts "sta: $top done"
