# Post-synthesis setup timing of one unit at the slow corner, after fan-out buffering
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
set results $::env(RESULTS)

# Libraries and netlist
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}

# macros of the unit, as its flow configuration lists them
foreach lef $::env(MACRO_LEFS) {
  read_lef $lef
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $::env(UNIT)
read_sdc $results/1_synth.sdc

puts "Unbuffered netlist"
report_worst_slack -max -digits 1

# Synthesis leaves nets such as the array's mode bit with 2,000 loads on one inverter. We cap the
# fan-out at 16 and let the resizer build the buffer trees that placement would, so the figures
# below show logic depth rather than one huge slew. The cells are not placed, so there are no
# wires, and without -pre_placement the resizer only upsizes the drivers.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 16 [current_design]
repair_design -pre_placement
write_verilog $results/1_3_buffered.v

puts "Buffered netlist"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -fields {fanout} -digits 1

puts "Register to register"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {fanout} -digits 1

puts "From inputs"
report_checks -path_delay max -from [all_inputs] -fields {fanout} -digits 1

puts "To outputs"
report_checks -path_delay max -to [all_outputs] -fields {fanout} -digits 1
