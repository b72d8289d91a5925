# Top-level logic of qn_top, with every unit a black box
yosys -import

set root $::env(ROOT)
set include_args [list -I$root/rtl/include -I$root/rtl/upd -I$root/rtl/vec]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# Unit interfaces
set list_file [open $::env(TOP_F)]
set files {}
foreach line [split [read $list_file] \n] {
  if {$line ne "" && ![string match +* $line]} {
    lappend files $root/$line
  }
}
close $list_file
foreach file $files {
  if {[file tail $file] ne "qn_top.v"} {
    read_verilog -lib {*}$include_args $file
  }
}
read_verilog {*}$include_args [lsearch -inline -glob $files */qn_top.v]
hierarchy -check -top qn_top -chparam ARRAY_DIM $::env(ARRAY_DIM)

# Glue mapping
synth -top qn_top
dfflibmap -liberty [lindex $libs 3]
set abc_args {}
foreach lib $libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# The unit netlists carry no parameters, because each was synthesized at its own size. The
# instances drop theirs, so the timer does not look for them.
setparam -unset N -unset MAC_W qn_top/t:qn_*
write_verilog -noattr -noexpr -nohex -nodec $::env(GLUE)
