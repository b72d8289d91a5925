# Sign-off of a finished layout: no router DRC violation, every net routed, and no negative setup
# or hold slack at either corner with the extracted parasitics. Any miss, or a check that finds
# nothing to read, exits 1.
source $::env(SCRIPTS_DIR)/load.tcl
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
foreach file [list $drc_report $::env(RESULTS_DIR)/6_final.odb $::env(RESULTS_DIR)/6_final.sdc \
  $::env(RESULTS_DIR)/6_final.spef] {
  if {![file exists $file]} {
    puts "pnr-corners: no [file tail $file]"
    exit 1
  }
}
set failures 0

# Router DRC report, one "violation type" line per violation
set violations 0
set report [open $drc_report]
while {[gets $report line] >= 0} {
  if {[string match "violation type*" $line]} {
    incr violations
  }
}
close $report
puts "router DRC violations: $violations"
if {$violations > 0} {
  incr failures
}

load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Signal nets with more than one pin and no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$nets == 0} {
  puts "pnr-corners: no signal nets"
  exit 1
}
puts "unrouted nets: $unrouted of $nets"
if {$unrouted > 0} {
  incr failures
}

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    # find_timing_paths returns one path per group, in no slack order, so sort them
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "pnr-corners: no $check path at $corner"
      exit 1
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "%s %s slack %.1f ps" $corner $check $slack]
    if {$slack < 0} {
      incr failures
    }
  }
}

if {$failures > 0} {
  puts "pnr-corners: $failures checks failed"
  exit 1
}
puts "pnr-corners: passed"
