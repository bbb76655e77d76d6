# CLOCK
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# A fifth of the period is left outside a port that a flop launches or captures directly on
# one side. A port with logic on both sides takes its maximum delay from the port budget table
# instead, so that the two ends of every path across it add up to at least the period.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 20

set data_inputs [all_inputs -no_clocks]

# Minimum delays of a unit start at the clock pin of one of its flops, because the flop across
# the port sits behind the same tree. From the ideal edge every input missed hold by the tree latency.
# OpenSTA keeps one reference pin per port and clock, so the maximum delays use a virtual clock.
# The ports of cit_top leave the block and keep the ideal edge.
create_clock -name clk_ideal -period $clock_period

set hold_clock clk_ideal
set hold_reference {}
if {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) ne "cit_top"} {
  set clock_flops [get_cells -quiet -of_objects [get_nets -quiet clk] -filter "ref_name =~ DFF*"]
  if {[llength $clock_flops] > 0} {
    set hold_clock clk
    set hold_reference [list -reference_pin [get_pins -of_objects [lindex $clock_flops 0] -filter "name == CLK"]]
  }
}

set_input_delay -max $input_delay_max -clock clk_ideal $data_inputs
set_input_delay -min $input_delay_min -clock $hold_clock -add_delay {*}$hold_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk_ideal [all_outputs]
set_output_delay -min $output_delay_min -clock $hold_clock -add_delay {*}$hold_reference [all_outputs]
source [file join $::env(SYN_DIR) port_budget.sdc]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# The top-level reset asserts asynchronously and is released through cit_reset_sync, so
# the port itself is not timed. Inside a unit rst_n comes from that synchronizer and is
# timed like any other input.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "cit_top"} {
  set_false_path -from [get_ports rst_n]
}
