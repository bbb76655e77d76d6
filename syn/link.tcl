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

# WORST PATHS
source [file join [file dirname [info script]] worst_paths.tcl]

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
puts "SUMMARY model_seconds [expr {[clock seconds] - $run_start}]"

# CROSSINGS
# The worst setup and hold path into and out of every part, which its own run timed against
# the port budget only, and between every two parts at this level. A search through every
# port of a large part re-times the netlist and took longer than the rest of the run, so the
# boundaries are read from the slacks of the leaf pins on their nets instead. The slack of a
# pin is the worst over both corners, which is WC for setup and BC for hold here, and each line
# names the startpoint of that path and the leaf pin where it crosses.
proc leaf_pins_on {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    return {}
  }
  set pins {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    # Pins of a black box have no timing, and OpenSTA cannot read their properties.
    if {[sta::Pin_is_top_level_port $other]
        || ([sta::Pin_is_leaf $other] && [sta::Pin_liberty_port $other] ne "NULL")} {
      lappend pins $other
    }
  }
  $iterator finish
  return $pins
}

proc is_under {pin prefix} {
  return [string equal -length [string length $prefix] $prefix [get_full_name $pin]]
}

# Loads of a part pin on the far side of the boundary: inside the instance for an input,
# outside it for an output. A pin of a timing model is a leaf pin and is its own load.
proc crossing_loads {pin instance} {
  if {[sta::Pin_is_leaf $pin]} {
    if {[get_property $pin direction] eq "input"} {
      return [list $pin]
    }
    set inside 0
  } else {
    set inside [expr {[get_property $pin direction] eq "input"}]
  }
  set prefix "[get_full_name $instance]/"
  set loads {}
  foreach other [leaf_pins_on $pin] {
    if {[sta::Pin_is_top_level_port $other]} {
      if {!$inside && [get_property $other direction] eq "output"} {
        lappend loads $other
      }
    } elseif {[sta::Pin_is_load $other] && [is_under $other $prefix] == $inside} {
      lappend loads $other
    }
  }
  return $loads
}

# Clock pins and unconstrained pins, such as the reset pins of flops here, carry no boundary.
# Tcl reads the string INF as a number, so such a pin is marked "none".
proc pin_slack {pin delay} {
  if {![sta::Pin_is_top_level_port $pin] && [get_property $pin is_clock]} {
    return "none"
  }
  set slack [get_property $pin [expr {$delay eq "max" ? "slack_max" : "slack_min"}]]
  if {![string is double -strict $slack] || abs($slack) >= 1e15} {
    return "none"
  }
  return $slack
}

# Keeps the worst pin of a boundary in a dict entry {slack pin}.
proc keep_worst {worst_name key slack pin} {
  upvar $worst_name worst
  if {$slack eq "none"} {
    return
  }
  if {![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0]} {
    dict set worst $key [list $slack $pin]
  }
}

proc boundary_line {label entry delay} {
  if {$entry eq ""} {
    return "$label unconstrained"
  }
  lassign $entry slack pin
  set start "unknown"
  catch {
    set path [sta::vertex_worst_slack_path [lindex [$pin vertices] 0] $delay]
    set start [get_full_name [[$path start_path] pin]]
  }
  return "$label [sta::format_time [expr {$slack * 1e-12}] 1] $start [get_full_name $pin]"
}

foreach part $::env(SYN_PARTS) {
  if {$part eq $::env(DESIGN_NAME)} {
    continue
  }
  set worst [dict create]
  foreach instance [instances_of $part] {
    foreach pin [get_pins -quiet -of_objects $instance] {
      set direction [get_property $pin direction]
      foreach load [crossing_loads $pin $instance] {
        foreach delay {max min} {
          keep_worst worst $direction,$delay [pin_slack $load $delay] $load
        }
      }
    }
  }
  foreach {direction label} {input into output out_of} {
    foreach {check delay} {setup max hold min} {
      set entry [expr {[dict exists $worst $direction,$delay] ? [dict get $worst $direction,$delay] : ""}]
      puts "CROSSING [boundary_line "${label}_$part $check" $entry $delay]"
    }
  }
}

# PATHS BETWEEN PARTS
# Each input of a part or timing model at this level is charged to the part that drives its
# net. An input driven by the logic of this level is charged to the unit itself, and one driven
# by a port to the ports.
set owners [dict create]
set children {}
foreach part [concat $::env(SYN_PARTS) $model_names] {
  if {$part eq $::env(DESIGN_NAME)} {
    continue
  }
  foreach instance [get_cells -quiet -filter "ref_name == $part" *] {
    dict set owners [get_full_name $instance] $part
    lappend children $instance
  }
}

proc owner_of {pin} {
  if {[sta::Pin_is_top_level_port $pin]} {
    return ports
  }
  set first [lindex [split [get_full_name $pin] /] 0]
  return [expr {[dict exists $::owners $first] ? [dict get $::owners $first] : $::env(DESIGN_NAME)}]
}

set worst [dict create]
foreach instance $children {
  set to [dict get $owners [get_full_name $instance]]
  foreach pin [get_pins -quiet -filter "direction == input" -of_objects $instance] {
    set from ""
    foreach other [leaf_pins_on $pin] {
      if {[sta::Pin_is_top_level_port $other] ? [get_property $other direction] eq "input" \
            : [sta::Pin_is_driver $other]} {
        set from [owner_of $other]
        break
      }
    }
    if {$from eq "" || $from eq "ports" || $from eq $to} {
      continue
    }
    foreach load [crossing_loads $pin $instance] {
      foreach delay {max min} {
        keep_worst worst ${from}_to_$to,$delay [pin_slack $load $delay] $load
      }
    }
  }
}
foreach key [lsort [dict keys $worst *,max]] {
  set pair [string range $key 0 end-4]
  foreach {check delay} {setup max hold min} {
    set entry [expr {[dict exists $worst $pair,$delay] ? [dict get $worst $pair,$delay] : ""}]
    puts "BETWEEN [boundary_line "$pair $check" $entry $delay]"
  }
}

# RUN
# Wall time and peak resident memory of this OpenSTA process, read from Linux.
set channel [open /proc/self/status]
regexp {VmHWM:\s+([0-9]+)} [read $channel] -> peak_kb
close $channel
puts "SUMMARY run_seconds [expr {[clock seconds] - $run_start}]"
puts "SUMMARY peak_memory_kb $peak_kb"
