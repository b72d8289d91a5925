# Setup timing of qn_top at the slow corner, stitched from the buffered unit netlists
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Libraries
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty $lib
}

# Netlists. A unit without one is linked as a black box and every path through it is lost, so
# the report is still written for the other units and the run fails at the end.
set missing {}
foreach unit $::env(TOP_UNITS) netlist $::env(TOP_NETLISTS) {
  if {[file exists $netlist]} {
    read_verilog $netlist
  } else {
    lappend missing $unit
  }
}
read_verilog $::env(TOP_GLUE)
link_design qn_top
read_sdc $::env(SDC_FILE)

# Units by instance
set instances {}
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {[lsearch -exact $::env(TOP_UNITS) $module] >= 0} {
    set name [get_full_name $cell]
    lappend instances $name
    set module_of($name) $module
  }
}
foreach unit $::env(TOP_UNITS) {
  if {[lsearch -exact [array get module_of] $unit] < 0} {
    error "qn_top has no instance of $unit"
  }
}
set instances [lsort $instances]

proc unit_of {name} {
  return [lindex [split $name /] 0]
}

# Cells, area, boundary pins and timing ends of each unit
foreach cell [get_lib_cells */*] {
  set lib_area([get_name $cell]) [get_property $cell area]
}
foreach name $instances {
  set cells($name) 0
  set area($name) 0.0
  set ends($name) {}
  set inputs($name) {}
  set outputs($name) {}
  foreach cell [get_cells $name/*] {
    incr cells($name)
    set area($name) [expr {$area($name) + $lib_area([get_property $cell ref_name])}]
  }
  foreach pin [get_pins $name/*] {
    if {[get_name $pin] eq "clk"} {
      continue
    }
    if {[get_property $pin direction] eq "input"} {
      lappend inputs($name) $pin
    } else {
      lappend outputs($name) $pin
    }
  }
}
set glue_cells 0
set glue_area 0.0
foreach cell [get_cells *] {
  if {![info exists module_of([get_full_name $cell])]} {
    incr glue_cells
    set glue_area [expr {$glue_area + $lib_area([get_property $cell ref_name])}]
  }
}

# Flop D, set and reset pins and macro inputs end the paths of each unit. Each unit run buffers
# its reset ports to the same fan-out cap as its other nets, so the release is timed through
# those trees.
foreach name $instances {
  set resets($name) {}
}
set all_resets {}
foreach pin [all_registers -data_pins] {
  set name [unit_of [get_full_name $pin]]
  switch -- [get_name $pin] {
    D {
      lappend ends($name) $pin
    }
    RESETN -
    SETN {
      lappend ends($name) $pin
      if {[info exists module_of($name)]} {
        lappend resets($name) $pin
        lappend all_resets $pin
      }
    }
  }
}
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[get_name $pin] ne "clk"} {
      lappend ends([unit_of [get_full_name $cell]]) $pin
    }
  }
}

set all_inputs {}
set all_outputs {}
set all_ends {}
foreach name $instances {
  set all_inputs [concat $all_inputs $inputs($name)]
  set all_outputs [concat $all_outputs $outputs($name)]
  set all_ends [concat $all_ends $ends($name)]
}

proc slack_of {path} {
  return [format "%.1f" [get_property $path slack]]
}

proc worst_slack {args} {
  set paths [find_timing_paths -path_delay max -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  return [slack_of [lindex $paths 0]]
}

# Units a path passes through, in order
proc path_units {path} {
  set units {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return $units
}

# A search frees the paths of the one before, so each list is read out before the next search.
proc path_records {paths} {
  set records {}
  foreach path $paths {
    lappend records [list [slack_of $path] [path_units $path] \
      [get_full_name [get_property $path endpoint]]]
  }
  return $records
}

# Each filtered search costs about a full timing update, so one search with many endpoints serves
# every unit, and a unit gets its own search only when none of its endpoints made the list. The
# reset pins form a path group of their own (asynchronous), and find_timing_paths lists the groups
# one after the other, so every search sorts by slack across them.
set path_count 5000
set failures {}

# Between units
set paths [find_timing_paths -path_delay max -through $all_outputs -to $all_ends -sort_by_slack \
  -group_path_count $path_count]
puts "Worst path between units"
if {[llength $paths] == 0} {
  puts "none"
  lappend failures "no path between units"
}
sta::report_path_ends [lrange $paths 0 0]
set between [path_records $paths]

puts "Ten worst paths between units"
puts [format "%10s  %-30s %s" slack_ps units endpoint]
foreach record [lrange $between 0 9] {
  lassign $record slack units endpoint
  puts [format "%10s  %-30s %s" $slack [join $units " > "] $endpoint]
}
puts ""

foreach record $between {
  lassign $record slack units endpoint
  set name [lindex $units end]
  if {![info exists entering($name)] && [llength [lsearch -all -exact -not $units $name]] > 0} {
    set entering($name) $slack
  }
}
foreach name $instances {
  if {![info exists entering($name)]} {
    set other_outputs {}
    foreach other $instances {
      if {$other ne $name} {
        set other_outputs [concat $other_outputs $outputs($other)]
      }
    }
    set entering($name) none
    if {[llength $ends($name)] > 0} {
      set entering($name) [worst_slack -through $other_outputs -to $ends($name)]
    }
  }
}

# Scratchpad grant, from a requester's address through the bank hash and arbiter to its grant
set spad_inputs [get_pins {u_spad/rd_addr* u_spad/wr_addr*}]
set spad_grants [get_pins {u_spad/rd_gnt* u_spad/wr_gnt*}]
set paths [find_timing_paths -path_delay max -through $spad_inputs -through $spad_grants \
  -to $all_ends -sort_by_slack -group_path_count $path_count]
puts "Worst scratchpad grant path"
if {[llength $paths] == 0} {
  puts "none"
  lappend failures "no scratchpad grant path"
}
sta::report_path_ends [lrange $paths 0 0]
set grant [path_records $paths]

puts "Scratchpad grant slack"
puts [format "%-11s %10s  %s" requester slack_ps endpoint]
set seen {}
foreach record $grant {
  lassign $record slack units endpoint
  set name [lindex $units end]
  if {[lsearch -exact $seen $name] < 0} {
    lappend seen $name
    puts [format "%-11s %10s  %s" $name $slack $endpoint]
  }
}
puts ""

# Writeback stall enable, from the port queue flags and the tile store occupancy to the registers
# of the combine adders
set stall_starts {}
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {[string match u_wb/*g_array_port* $name] || [string match u_wb/*u_transpose* $name]} {
    lappend stall_starts $pin
  }
}
set stall_ends {}
foreach pin $ends(u_wb) {
  if {[string match u_wb/*u_combine* [get_full_name $pin]]} {
    lappend stall_ends $pin
  }
}
puts "Writeback stall enable"
set paths {}
if {[llength $stall_starts] > 0 && [llength $stall_ends] > 0} {
  set paths [find_timing_paths -path_delay max -from $stall_starts -to $stall_ends -sort_by_slack]
}
set stall_slack none
if {[llength $paths] == 0} {
  puts "none"
  lappend failures "no writeback stall enable path"
} else {
  set stall_slack [slack_of [lindex $paths 0]]
}
sta::report_path_ends $paths

puts "Other paths"
puts [format "%-24s %10s" writeback_stall_enable $stall_slack]
puts [format "%-24s %10s" from_top_inputs [worst_slack -from [all_inputs]]]
puts [format "%-24s %10s" to_top_outputs [worst_slack -to [all_outputs]]]
puts ""

# Reset release, the recovery check at every set and reset pin
set paths [find_timing_paths -path_delay max -to $all_resets -sort_by_slack \
  -group_path_count $path_count]
puts "Worst reset release path"
if {[llength $paths] == 0} {
  puts "none"
  lappend failures "no reset release path"
}
sta::report_path_ends [lrange $paths 0 0]
foreach record [path_records $paths] {
  lassign $record slack units endpoint
  set name [unit_of $endpoint]
  if {![info exists release($name)]} {
    set release($name) [list $slack [lindex $units 0] $endpoint]
  }
}
foreach name $instances {
  if {![info exists release($name)] && [llength $resets($name)] > 0} {
    set paths [find_timing_paths -path_delay max -to $resets($name) -sort_by_slack]
    foreach record [path_records [lrange $paths 0 0]] {
      lassign $record slack units endpoint
      set release($name) [list $slack [lindex $units 0] $endpoint]
    }
  }
}

puts "Reset release slack"
puts [format "%-11s %10s %10s  %-11s %s" instance async_flops slack_ps from endpoint]
foreach name $instances {
  if {[info exists release($name)]} {
    lassign $release($name) slack from endpoint
  } else {
    lassign {none - -} slack from endpoint
    lappend failures "no reset release path into $name"
  }
  set flops {}
  foreach pin $resets($name) {
    lappend flops [regsub {/[^/]+$} [get_full_name $pin] {}]
  }
  puts [format "%-11s %10d %10s  %-11s %s" $name [llength [lsort -unique $flops]] $slack $from \
    $endpoint]
}
puts ""

# What is left once every path across a unit boundary is cut stays inside one unit.
set_false_path -through $all_inputs
set_false_path -through $all_outputs
foreach path [find_timing_paths -path_delay max -to $all_ends -sort_by_slack \
  -group_path_count $path_count] {
  set name [unit_of [get_full_name [get_property $path endpoint]]]
  if {![info exists inside($name)]} {
    set inside($name) [slack_of $path]
  }
}
foreach name $instances {
  if {![info exists inside($name)]} {
    set inside($name) none
    if {[llength $ends($name)] > 0} {
      set inside($name) [worst_slack -to $ends($name)]
    }
  }
}

puts "Units"
puts [format "%-11s %-12s %9s %12s %10s %10s" instance module cells area_um2 inside_ps \
  entering_ps]
foreach name $instances {
  puts [format "%-11s %-12s %9d %12.1f %10s %10s" $name $module_of($name) $cells($name) \
    $area($name) $inside($name) $entering($name)]
}
puts [format "%-11s %-12s %9d %12.1f" glue qn_top $glue_cells $glue_area]
puts ""

if {[llength $missing] > 0} {
  lappend failures "missing unit netlists: [join $missing {, }]"
}
if {[llength $failures] > 0} {
  puts "Failed"
  foreach failure $failures {
    puts $failure
  }
  exit 1
}
