# PORT BUDGET TABLE
# A port listed in the table takes its maximum delay from there, and every other port keeps
# the fifth of the period. The minimum delays are unchanged. The flow copies the SDC into its
# results folder before reading it, so the table is found through SYN_DIR.
source [file join $::env(SYN_DIR) port_budget.tcl]

foreach {budget_design budget_port budget_direction budget_delay} $port_budget {
  if {$budget_design ne $::env(DESIGN_NAME)} {
    continue
  }
  set budget_pins [get_ports -quiet $budget_port]
  if {[llength $budget_pins] == 0} {
    error "port budget: $budget_design has no port $budget_port"
  }
  if {$budget_direction eq "input"} {
    set_input_delay -max $budget_delay -clock clk_ideal -add_delay $budget_pins
  } else {
    set_output_delay -max $budget_delay -clock clk_ideal -add_delay $budget_pins
  }
}
