# PORT BUDGET TABLE
# The flow copies the SDC into its results folder before reading it, so the table is found
# through SYN_DIR.
source [file join $::env(SYN_DIR) port_budget.tcl]

# OpenSTA merges an -add_delay on the same clock and edge by keeping the larger value, so a
# table entry below the default would not take effect. The default maximum is removed first,
# and the minimum delay on the hold clock is left as it is.
foreach {budget_design budget_port budget_direction budget_delay} $port_budget {
  if {$budget_design ne $::env(DESIGN_NAME)} {
    continue
  }
  set budget_pins [get_ports -quiet $budget_port]
  if {[llength $budget_pins] == 0} {
    error "port budget: $budget_design has no port $budget_port"
  }
  if {$budget_direction eq "input"} {
    unset_input_delay -max -clock clk_ideal $budget_pins
    set_input_delay -max $budget_delay -clock clk_ideal -add_delay $budget_pins
  } else {
    unset_output_delay -max -clock clk_ideal $budget_pins
    set_output_delay -max $budget_delay -clock clk_ideal -add_delay $budget_pins
  }
}
