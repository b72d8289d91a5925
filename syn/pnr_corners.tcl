# Worst setup and hold slack of a finished layout at each corner, with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    # find_timing_paths returns one path per group, in no slack order, so sort them
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "pnr-corners: no $check path at $corner"
      exit 1
    }
    puts [format "%s %s slack %.1f ps" $corner $check [get_property [lindex $paths 0] slack]]
  }
}
