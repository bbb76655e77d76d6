# Setup and hold at both corners for one flow stage, read by syn/syn.mk.
source $::env(SCRIPTS_DIR)/load.tcl

if {$::env(REPORT_STAGE) eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Resets are still unbuffered before placement, so only data pins are timed here.
  set_false_path -from [get_ports -quiet rst_n]
} elseif {$::env(REPORT_STAGE) eq "place"} {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} elseif {$::env(REPORT_STAGE) eq "cts"} {
  load_design 4_cts.odb 4_cts.sdc
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

# CONSTRAINT COVERAGE
check_setup -verbose

# SUMMARY
puts "SUMMARY cells [llength [get_cells *]]"
puts "SUMMARY macros [llength [get_cells -quiet -filter "ref_name =~ fake*" *]]"
foreach scene {WC BC} {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack] 0]
    if {$path_end eq ""} {
      puts "SUMMARY ${check}_$scene unconstrained"
    } else {
      puts "SUMMARY ${check}_$scene [sta::format_time [$path_end slack] 1]"
    }
  }
}

# CELLS PER UNIT
# A cell is counted against the first two levels of its instance name. A flattened netlist
# keeps the RTL names of flops and macros only, so its logic gates fall under "(top)". With
# SYNTH_HIERARCHICAL=1 every cell keeps the name of the unit it came from.
set unit_cells [dict create]
set unit_macros [dict create]
foreach cell [get_cells *] {
  set levels [lrange [split [get_full_name $cell] "/."] 0 end-1]
  if {[llength $levels] == 0} {
    set levels [list "(top)"]
  }
  set is_macro [string match fake* [get_property $cell ref_name]]
  for {set depth 1} {$depth <= 2 && $depth <= [llength $levels]} {incr depth} {
    set unit [join [lrange $levels 0 [expr {$depth - 1}]] /]
    dict incr unit_cells $unit
    if {$is_macro} {
      dict incr unit_macros $unit
    }
  }
}
foreach unit [lsort [dict keys $unit_cells]] {
  set macros [expr {[dict exists $unit_macros $unit] ? [dict get $unit_macros $unit] : 0}]
  puts "UNIT $unit cells [dict get $unit_cells $unit] macros $macros"
}

# WORST PATHS
source [file join [file dirname [info script]] worst_paths.tcl]

# FAILING ENDPOINTS
# Every setup endpoint below zero at the slow corner, up to a thousand.
set failing [find_timing_paths -path_delay max -scenes WC -group_path_count 1000 -endpoint_path_count 1 \
               -slack_max 0 -sort_by_slack]
puts "SUMMARY failing_setup_WC [llength $failing]"
puts "FAILING setup_WC"
report_checks -path_delay max -scenes WC -group_path_count 1000 -endpoint_path_count 1 -slack_max 0 \
  -format summary -digits 1
