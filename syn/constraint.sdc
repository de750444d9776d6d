# times in ps, loads in fF
set clk_period 2500
set in_max 500
set in_min 50
set out_max 500
set out_min 50
# port environment of the interface specification
set in_cell BUFx2_ASAP7_75t_R
set out_load 4.0

create_clock -name clk -period $clk_period [get_ports clk]
# Cycle jitter does not enter a hold check, which launches and captures on the
# same edge, so hold keeps only 20 ps for skew variation. With 50 ps on hold the
# register file inputs (50 ps hold time) overran the hold buffer limit in mcd_out.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays are taken from the clock arrival at one of the design's own
# flops, because the blocks on either side of a port sit on the same tree. From
# the ideal edge they would leave out the tree latency (about 150 ps at the fast
# corner and 250 ps at the slow one), which hold repair then adds to every input
# in buffers. Before clock tree synthesis the arrival is the ideal edge.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $in_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $in_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $out_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell $in_cell -pin Y $data_inputs
set_load $out_load [all_outputs]

# In mcd_top, rst_n drives only the asynchronous pins of the reset
# synchronizer, and the logic takes its reset from the second synchronizer
# flop alone, so no path from rst_n is timed. A unit laid out alone gets the
# synchronized reset on rst_n, which is timed like a data input.
if { [current_design] == "mcd_top" } {
  set_false_path -from [get_ports rst_n]
}
