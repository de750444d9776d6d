# times in ps
set clk_period 2500
set in_max 500
set in_min 50
set out_max 500
set out_min 50

# The blocks on either side of a port are clocked from the same tree, and
# their flops see about 100 ps of insertion delay at the fast corner. Input
# delays add that latency for the launching flop, and output delays subtract it
# for the capturing one, because with delays taken from the ideal edge hold
# repair buffers every input by the whole tree delay.
set clk_latency 100

create_clock -name clk -period $clk_period [get_ports clk]
# Cycle jitter does not enter a hold check, which launches and captures on the
# same edge, so hold keeps only 20 ps for skew variation. With 50 ps on hold the
# register file inputs (50 ps hold time) overran the hold buffer limit in mcd_out.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$in_max + $clk_latency}] -clock clk $data_inputs
set_input_delay -min [expr {$in_min + $clk_latency}] -clock clk $data_inputs
set_output_delay -max [expr {$out_max - $clk_latency}] -clock clk [all_outputs]
set_output_delay -min [expr {$out_min - $clk_latency}] -clock clk [all_outputs]

# reset
set_input_delay -max [expr {$in_max + $clk_latency}] -clock clk [get_ports rst_n]
set_input_delay -min [expr {$in_min + $clk_latency}] -clock clk [get_ports rst_n]

# In mcd_top, rst_n drives only the asynchronous pins of the reset
# synchronizer, whose release is resynchronized to clk, so no path from it is
# timed. A unit laid out alone gets the synchronized reset on rst_n, which is
# timed like a data input.
if { [current_design] == "mcd_top" } {
  set_false_path -from [get_ports rst_n]
}
