# 533 MHz core clock, half-cycle port budgets
set clk_period 1876
set port_budget [expr {$clk_period * 0.5}]

create_clock -name clk -period $clk_period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# The parent's flops that drive the unit's inputs sit on the same clock tree as the unit's own
# flops, so an input changes no earlier than that tree's insertion delay after the edge. The minimum
# input delay is the insertion delay at the fast corner of the update unit's clock tree (about 210 ps
# in make pnr UNIT=qn_upd), rounded down. Without it hold repair buffers every input path against
# the whole insertion delay. The maximum stays half a cycle from the ideal edge.
set clk_insertion_min 200
set_input_delay -max $port_budget -clock clk $data_inputs
set_input_delay -min $clk_insertion_min -clock clk $data_inputs
set_output_delay -max $port_budget -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The rst_n of qn_top asserts asynchronously and is released through the reset synchronizers of
# qn_rst_ctrl, so it is cut in those two designs alone. Every other unit takes its rst_n and
# unit_rst_n from the synchronizer flops, so their release is timed for recovery and removal with
# the budgets of a data input.
set_input_delay -max $port_budget -clock clk [get_ports rst_n]
set_input_delay -min $clk_insertion_min -clock clk [get_ports rst_n]
if {[lsearch -exact {qn_top qn_rst_ctrl} [current_design]] >= 0} {
  set_false_path -from [get_ports rst_n]
}
