# Links the part netlists of one unit into a hierarchical netlist and times it at both corners.
set run_start [clock seconds]
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# A part given as a timing model is read as a Liberty cell per corner.
set model_names {}
foreach model [split [string trim [expr {[info exists ::env(SYN_MODELS)] ? $::env(SYN_MODELS) : ""}]]] {
  lappend model_names [file tail $model]
  foreach corner $::env(CORNERS) {
    read_liberty -corner $corner [file join $model [file tail $model]_$corner.lib]
  }
}

foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
# A part timed alone keeps its own parts as black boxes. A linked unit must resolve them all.
if {[info exists ::env(SYN_BLACK_BOXES)] && $::env(SYN_BLACK_BOXES) ne ""} {
  link_design $::env(DESIGN_NAME)
} else {
  link_design -no_black_boxes $::env(DESIGN_NAME)
}
read_sdc $::env(SDC_FILE)

# Only data pins are timed before placement. The reset nets are still unbuffered, so the
# reset port and the recovery and removal checks are left out here.
set_false_path -from [get_ports -quiet rst_n]
set sta_recovery_removal_checks_enabled 0

proc instances_of {part} {
  if {$part eq $::env(DESIGN_NAME)} {
    return [list ""]
  }
  return [get_cells -hierarchical -filter "ref_name == $part" *]
}

# The instance of a timing model is a leaf cell, and is counted with its model instead.
proc leaf_cells {instance pattern} {
  set prefix [expr {$instance eq "" ? "" : "[get_full_name $instance]/"}]
  set leaves [get_cells -quiet -filter "is_hierarchical == 0 && ref_name =~ $pattern" "$prefix*"]
  if {[llength $::model_names] == 0} {
    return $leaves
  }
  set cells {}
  foreach cell $leaves {
    if {[lsearch -exact $::model_names [get_property $cell ref_name]] < 0} {
      lappend cells $cell
    }
  }
  return $cells
}

proc part_pins {part direction} {
  set pins {}
  foreach instance [instances_of $part] {
    lappend pins {*}[get_pins -quiet -filter "direction == $direction" -of_objects $instance]
  }
  return $pins
}

# CELLS PER PART
# A part's own cells are counted in its first instance, without the parts under it.
set total_cells 0
set total_macros 0
foreach part $::env(SYN_PARTS) {
  set instances [llength [instances_of $part]]
  set first [lindex [instances_of $part] 0]
  set cells [llength [leaf_cells $first *]]
  set macros [llength [leaf_cells $first fake*]]
  incr total_cells [expr {$cells * $instances}]
  incr total_macros [expr {$macros * $instances}]
  puts "PART $part instances $instances cells $cells macros $macros"
}

# A timing model carries the cell and macro counts of its own linked run in a file beside it.
foreach model [split [string trim [expr {[info exists ::env(SYN_MODELS)] ? $::env(SYN_MODELS) : ""}]]] {
  set name [file tail $model]
  set instances [llength [get_cells -quiet -hierarchical -filter "ref_name == $name" *]]
  set counts [file join $model ${name}_cells.txt]
  if {[file exists $counts]} {
    set channel [open $counts]
    lassign [read $channel] cells macros
    close $channel
    incr total_cells [expr {$cells * $instances}]
    incr total_macros [expr {$macros * $instances}]
    puts "PART $name instances $instances cells $cells macros $macros model"
  } else {
    puts "PART $name instances $instances cells unknown macros unknown model"
  }
}
puts "SUMMARY cells $total_cells"
puts "SUMMARY macros $total_macros"

# SLACK PER CORNER
foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack] 0]
    if {$path_end eq ""} {
      puts "SUMMARY ${check}_$scene unconstrained"
    } else {
      puts "SUMMARY ${check}_$scene [sta::format_time [$path_end slack] 1]"
    }
  }
}

# CROSSINGS
# The worst setup path at WC and hold path at BC into and out of every part, which its own
# run timed against the port budget only.
foreach part $::env(SYN_PARTS) {
  if {$part eq $::env(DESIGN_NAME)} {
    continue
  }
  foreach {direction label} {input into output out_of} {
    set pins [part_pins $part $direction]
    foreach {check delay scene} {setup max WC hold min BC} {
      set path_end [lindex [find_timing_paths -through $pins -path_delay $delay -scenes $scene \
                              -sort_by_slack] 0]
      if {$path_end eq ""} {
        puts "CROSSING ${label}_$part ${check}_$scene unconstrained"
      } else {
        puts "CROSSING ${label}_$part ${check}_$scene [sta::format_time [$path_end slack] 1]\
              [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]"
      }
    }
  }
}

# PATHS BETWEEN PARTS
# The worst setup path at WC and hold path at BC from each part instantiated at this level,
# a timing model included, into each other one.
set children {}
foreach part [concat $::env(SYN_PARTS) $model_names] {
  if {$part ne $::env(DESIGN_NAME) && [llength [get_cells -quiet -filter "ref_name == $part" *]] > 0} {
    lappend children $part
  }
}
# A part output that drives a part input on the same net is one wire arc, and OpenSTA
# advances a path past only one -through per arc, so a search through both sets of pins
# finds no path there. The inputs that the part drives directly are found by net and searched
# alone. Parts joined through logic of this level are searched through both sets.
proc part_nets {pins} {
  set nets [dict create]
  foreach pin $pins {
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne ""} {
      dict set nets [get_full_name $net] 1
    }
  }
  return $nets
}

foreach from $children {
  set out_pins [get_pins -quiet -filter "direction == output" -of_objects [get_cells -filter "ref_name == $from" *]]
  set out_nets [part_nets $out_pins]
  foreach to $children {
    if {$to eq $from} {
      continue
    }
    set in_pins [get_pins -quiet -filter "direction == input" -of_objects [get_cells -filter "ref_name == $to" *]]
    set driven {}
    foreach pin $in_pins {
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne "" && [dict exists $out_nets [get_full_name $net]]} {
        lappend driven $pin
      }
    }
    # A path end is freed by the next search, so its figures are read at once.
    foreach {check delay scene} {setup max WC hold min BC} {
      set searches [list [list -through $out_pins -through $in_pins]]
      if {[llength $driven] > 0} {
        lappend searches [list -through $driven]
      }
      set worst {}
      foreach search $searches {
        set path_end [lindex [find_timing_paths {*}$search -path_delay $delay -scenes $scene -sort_by_slack] 0]
        if {$path_end ne "" && ($worst eq "" || [$path_end slack] < [lindex $worst 0])} {
          set worst [list [$path_end slack] [get_full_name [get_property $path_end startpoint]] \
                       [get_full_name [get_property $path_end endpoint]]]
        }
      }
      if {$worst ne ""} {
        lassign $worst slack startpoint endpoint
        puts "BETWEEN ${from}_to_$to ${check}_$scene [sta::format_time $slack 1] $startpoint $endpoint"
      }
    }
  }
}

# WORST PATHS
puts "WORST setup_WC"
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
puts "WORST hold_BC"
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1
report_checks -path_delay min -scenes BC -digits 1

# FAILING ENDPOINTS
set failing [find_timing_paths -path_delay max -scenes WC -group_path_count 1000 -endpoint_path_count 1 \
               -slack_max 0 -sort_by_slack]
puts "SUMMARY failing_setup_WC [llength $failing]"
puts "FAILING setup_WC"
report_checks -path_delay max -scenes WC -group_path_count 1000 -endpoint_path_count 1 -slack_max 0 \
  -format end -digits 1

# TIMING MODEL
# The interface timing of the linked unit at each corner, for a parent too large to link whole.
if {[info exists ::env(SYN_MODEL_DIR)] && $::env(SYN_MODEL_DIR) ne ""} {
  file mkdir $::env(SYN_MODEL_DIR)
  set channel [open [file join $::env(SYN_MODEL_DIR) $::env(DESIGN_NAME)_cells.txt] w]
  puts $channel "$total_cells $total_macros"
  close $channel
  foreach scene $::env(CORNERS) {
    write_timing_model -scene $scene -library_name $::env(DESIGN_NAME)_$scene -cell_name $::env(DESIGN_NAME) \
      [file join $::env(SYN_MODEL_DIR) $::env(DESIGN_NAME)_$scene.lib]
  }
}

# RUN
# Wall time and peak resident memory of this OpenSTA process, read from Linux.
set channel [open /proc/self/status]
regexp {VmHWM:\s+([0-9]+)} [read $channel] -> peak_kb
close $channel
puts "SUMMARY run_seconds [expr {[clock seconds] - $run_start}]"
puts "SUMMARY peak_memory_kb $peak_kb"
