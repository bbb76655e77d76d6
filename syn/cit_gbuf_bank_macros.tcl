# BANK PAIRS
# The four macros of the bank sit along the bottom of the core in two pairs. The two
# macros of a pair face each other across a channel that holds the row select and read
# mux. Only R0 and MY are used, so every clock pin lies on the top edge of its macro,
# towards the flops, and the clock tree reaches the macros as early as the flops.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set macro_width 33.25
set macro_height 84.0
set gap 4.0
set margin 4.0
set macro_count 4

set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set pair_pitch [expr {($core_width - 2 * $margin + $gap) / 2}]
set channel [expr {$pair_pitch - $gap - 2 * $macro_width}]
if {$channel < 8.0} {
  error "Bank channel of $channel um is too narrow, lower CORE_UTILIZATION."
}
if {$core_height < $macro_height + 2 * $margin + 20.0} {
  error "Core of $core_height um leaves too little height above the macros."
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
if {[llength $macros] != $macro_count} {
  error "Expected $macro_count macros, found [llength $macros]."
}

set index 0
foreach name [lsort -dictionary $macros] {
  set pair [expr {$index / 2}]
  set x [expr {$core_x + $margin + $pair * $pair_pitch}]
  if {$index % 2 == 0} {
    set orientation MY
  } else {
    set x [expr {$x + $macro_width + $channel}]
    set orientation R0
  }
  set y [expr {$core_y + $margin}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr index
}
puts "Placed [llength $macros] macros in two pairs, channel $channel um."
