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
set max_fanout 16
set_max_fanout $max_fanout [current_design]
repair_design -pre_placement
write_verilog $results/1_3_buffered.v

# The reset ports are buffered like any other input, so the release is timed through the trees
# that placement would build. A reset net left above the cap means the resizer skipped it.
set reset_nets [get_nets -quiet {rst_n unit_rst_n}]
set reset_pins [get_pins -quiet -hierarchical -filter "name == RESETN || name == SETN" *]
set reset_nets [concat $reset_nets [get_nets -quiet -of_objects $reset_pins]]
set reset_fanout 0
foreach net $reset_nets {
  set driver [get_cells -quiet -of_objects \
    [get_pins -quiet -of_objects $net -filter "direction == output"]]
  if {[llength $driver] > 0 && [string match TIE* [get_property $driver ref_name]]} {
    continue
  }
  set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  if {$loads > $reset_fanout} {
    set reset_fanout $loads
  }
}
puts "Reset nets"
puts "reset pins [llength $reset_pins], largest fan-out of a reset net $reset_fanout"
if {$reset_fanout > $max_fanout} {
  puts "reset nets above the fan-out cap of $max_fanout"
  exit 1
}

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

puts "Reset release"
set paths [find_timing_paths -path_delay max -to $reset_pins -sort_by_slack]
if {[llength $paths] == 0} {
  puts "reset release slack none"
} else {
  puts [format "reset release slack %.1f" [get_property [lindex $paths 0] slack]]
}
report_checks -path_delay max -to $reset_pins -fields {fanout} -digits 1
