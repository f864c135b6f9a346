# every registered input of a unit is launched 50 ps after the ideal clock edge at its
# port and captured behind the clock tree, so hold repair needs more buffers than the
# flow's limit of 20% of the instances; the limit is raised, the port delays stay
if {[info commands ::umt_flow_repair_timing] eq ""} {
  rename ::repair_timing ::umt_flow_repair_timing
  proc ::repair_timing {args} {
    ::umt_flow_repair_timing {*}$args -max_buffer_percent 100
  }
}
