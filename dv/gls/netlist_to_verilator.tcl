# Rebuild a synthesized netlist from the cell functions of the liberty files, for Verilator
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7
set top $::env(GLS_TOP)

# Cell functions come from the liberty files, because Verilator cannot read the UDP tables of the
# cell models. The clock gates of the SEQ library have no function, so that library is read with
# -ignore_miss_func and we reject any clock gate, latch or scan flop in the netlist.
foreach group {AO_RVT_TT_nldm_211120.lib.gz OA_RVT_TT_nldm_211120.lib.gz
               SIMPLE_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz} {
  read_liberty $platform/lib/NLDM/asap7sc7p5t_$group
}
read_liberty -ignore_miss_func $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib

# SRAM macros stay black boxes, filled in later by the models of dv/gls
foreach lib $::env(GLS_MACRO_LIBS) {
  read_liberty -lib $lib
}

read_verilog $::env(GLS_NETLIST)
hierarchy -check -top $top

# cells without a function
select -assert-none t:ICG* t:DHL* t:DLL* t:SDF*

# One flat module under the name of the RTL one. Modules that the harness reads by name keep
# their own level where synthesis kept them.
setattr -mod -unset keep_hierarchy
foreach module $::env(GLS_KEEP) {
  setattr -mod -set keep_hierarchy 1 =$module
}
flatten -noscopeinfo
hierarchy -top $top
opt_clean -purge
check -assert
stat
write_verilog -noattr $::env(GLS_OUT)

# The harness is built with -GARRAY_DIM, which Verilator rejects on a module without that
# parameter, so the top gets back the parameters it was synthesized with.
if {$::env(GLS_PARAMS) ne ""} {
  set file [open $::env(GLS_OUT)]
  set text [read $file]
  close $file
  set parameters ""
  foreach {name value} $::env(GLS_PARAMS) {
    append parameters "\n  parameter $name = $value;"
  }
  set header "\nmodule $top\\(\[^;\]*\\);"
  if {![regsub $header $text "&$parameters" text]} {
    error "no module $top in $::env(GLS_OUT)"
  }
  set file [open $::env(GLS_OUT) w]
  puts -nonewline $file $text
  close $file
}
