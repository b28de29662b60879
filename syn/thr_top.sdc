# Synthesis timing constraints

# Clock at 425 MHz, in the picoseconds of the cell libraries
set clock_period 2353
set clock_port [get_ports i_clk]
create_clock -name core_clk -period $clock_period $clock_port

# Port budgets
# Each side of a port gets 30% of the period (700 ps) for its flop and wiring,
# because the MAC, the interconnect and the neighbouring units register their
# ports. The minimum input delay is the 33 ps clock-to-output of the platform's
# flop at the fast corner, used at both corners, and the minimum
# output delay is minus a 20 ps hold time of the receiving flop at the slow
# corner, which exceeds that at the fast one. After clock tree synthesis the layout flow
# measures these delays from the clock pins of each port's own sinks and adds
# their latency spread to the maximum (syn/pnr_ports.tcl), because the ideal
# edge then leads every sink.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max 700 $data_inputs
set_input_delay -clock core_clk -min 33 $data_inputs
set_output_delay -clock core_clk -max 700 [all_outputs]
set_output_delay -clock core_clk -min -20 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Reset before placement
# The reset net is not buffered until placement, so its fanout of every control
# flop gives a delay that means nothing yet. It is a false path in make synth and
# is timed like any other input in the layout flow (make pnr), which buffers it.
if {![info exists ::env(THR_PNR)]} {
  set_false_path -from [get_ports i_rst_n]
}

# Path groups
set registers [all_registers]
group_path -name in2reg -from $data_inputs -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2out -from $data_inputs -to [all_outputs]
