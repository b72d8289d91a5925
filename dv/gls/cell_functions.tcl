# ASAP7 cells as Verilog modules built from the functions in their liberty files
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7

# Verilator cannot read the UDP tables of the cell models. The clock gates of the SEQ library
# have no function, which prepare_netlist.tcl rejects in every netlist.
foreach group {AO_RVT_TT_nldm_211120.lib.gz OA_RVT_TT_nldm_211120.lib.gz
               SIMPLE_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz} {
  read_liberty $platform/lib/NLDM/asap7sc7p5t_$group
}
read_liberty -ignore_miss_func $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
# Each flop model also drives an unused inverted copy of its state, which would double the flops
opt_clean -purge
write_verilog -noattr $::env(GLS_OUT)
