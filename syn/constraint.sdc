# 533 MHz core clock, half-cycle port budgets
set clk_period 1876
set port_budget [expr {$clk_period * 0.5}]

create_clock -name clk -period $clk_period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -max $port_budget -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $port_budget -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# rst_n asserts asynchronously and is released through the reset synchronizer
set_input_delay -max $port_budget -clock clk [get_ports rst_n]
set_input_delay -min 0 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
