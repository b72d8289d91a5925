# Ready one synthesized part of the top for Icarus and Verilator
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7
set part $::env(GLS_PART)
set parts $::env(GLS_PARTS)
set output $::env(GLS_OUT)

# cells and macros as black boxes
foreach group {AO_RVT_TT_nldm_211120.lib.gz OA_RVT_TT_nldm_211120.lib.gz
               SIMPLE_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz} {
  read_liberty -lib $platform/lib/NLDM/asap7sc7p5t_$group
}
read_liberty -lib -ignore_miss_func $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
foreach lib $::env(GLS_MACRO_LIBS) {
  read_liberty -lib $lib
}

# The netlist of qn_top instantiates the units, which come from netlists of their own. Any
# definition of a unit in it is a black box and is dropped.
foreach netlist $::env(GLS_NETLISTS) {
  read_verilog $netlist
}
logger -nowarn {did not match any module}
foreach other $parts {
  if {$other ne $part} {
    delete =$other
  }
}
if {$part eq "qn_top"} {
  hierarchy -top $part
} else {
  hierarchy -check -top $part
}

# cells without a function in the liberty files
select -assert-none t:ICG* t:DHL* t:DLL* t:SDF*

write_verilog -noattr $output

# Synthesis keeps submodules under their RTL names (qn_fp_add in qn_upd and in qn_vec), so every
# submodule takes the part name as a prefix to avoid a clash with another part or with RTL.
tee -q -o $output.modules ls
set file [open $output.modules]
set modules [regexp -all -inline -line {^  (\S+)$} [read $file]]
close $file
file delete $output.modules

set file [open $output]
set text [read $file]
close $file
# Names with other characters than letters, digits and _ ($paramod of a kept parameterized
# module) are escaped identifiers, which start with a backslash and end at a space.
proc spelling {name} {
  if {[regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name]} {
    return $name
  }
  return "\\$name "
}
foreach {line module} $modules {
  set module [string trimleft $module "\\"]
  if {$module ne $part} {
    regsub -all {[][\\$.^*+?(){}|]} [spelling $module] {\\&} pattern
    set renamed [string map {& \\& \\ \\\\} [spelling ${part}__$module]]
    regsub -all -line "^(module |  )${pattern}(?=\[( \])" $text "\\1$renamed" text
  }
}

# The RTL parent sets parameters that the netlist no longer has, and both simulators reject a
# parameter that a module does not declare. The part gets them back with the synthesized values.
set parameters ""
foreach {name value} $::env(GLS_PARAMS) {
  append parameters "\n  parameter $name = $value;"
}
if {![regsub "\nmodule $part\\(\[^;\]*\\);" $text "&$parameters" text]} {
  error "no module $part in $output"
}
set file [open $output w]
puts -nonewline $file $text
close $file

