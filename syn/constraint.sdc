# times in ps
set clk_period 2500
set in_max 500
set in_min 50
set out_max 500
set out_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_input_delay -max $in_max -clock clk [get_ports rst_n]
set_input_delay -min $in_min -clock clk [get_ports rst_n]

# In mcd_top, rst_n drives only the asynchronous pins of the reset
# synchronizer, whose release is resynchronized to clk, so no path from it is
# timed. A unit laid out alone gets the synchronized reset on rst_n, which is
# timed like a data input.
if { [current_design] == "mcd_top" } {
  set_false_path -from [get_ports rst_n]
}
