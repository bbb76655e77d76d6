# One line per port with logic on both sides: design, port, direction and the maximum delay in
# ps outside the design. The delays of the driving and of the receiving design of every such
# path must add up to at least the period.
set port_budget {
}
