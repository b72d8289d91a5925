# Worst setup and hold slack of a finished layout at each corner, with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner]
    if {[llength $paths] == 0} {
      puts "pnr-corners: no $check path at $corner"
      exit 1
    }
    puts [format "%s %s slack %.1f ps" $corner $check [get_property [lindex $paths 0] slack]]
  }
}
