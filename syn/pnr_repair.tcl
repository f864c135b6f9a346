# the port delays refer to the virtual clock clk_port, whose latency is zero until the clock
# tree exists. Before each repair after the tree is built, its source latency is set to the
# smallest clock arrival at a register of this run, because in the block the register on the
# far side of a unit port hangs on the same tree. Inputs and outputs move together, so only
# the hold reference of the ports changes.
proc umt_set_port_latency {} {
  if {[llength [get_clocks -quiet clk_port]] == 0} {
    return
  }
  # a run without registers times only port to port, where the latency is on both ends
  set clock_pins [all_registers -clock_pins]
  if {[llength $clock_pins] == 0} {
    set_clock_latency -source 0 [get_clocks clk_port]
    puts "umt: port clock latency 0.0 ps, no registers in this run"
    return
  }
  set latency ""
  foreach pin $clock_pins {
    set arrival [get_property $pin arrival_min_rise]
    if {![string is double -strict $arrival]} {
      continue
    }
    if {$latency eq "" || $arrival < $latency} {
      set latency $arrival
    }
  }
  if {$latency eq ""} {
    error "umt: no register clock arrival to set the port clock latency from"
  }
  set_clock_latency -source $latency [get_clocks clk_port]
  puts [format "umt: port clock latency %.1f ps" $latency]
}

# Hold repair may add buffers up to half the instances, past the flow's 20%, because every
# output of a unit run guarantees 50 ps of hold after the port clock and a run with
# thousands of registered outputs needs one or two buffers on each.
if {[info commands ::umt_flow_repair_timing] eq ""} {
  rename ::repair_timing ::umt_flow_repair_timing
  proc ::repair_timing {args} {
    umt_set_port_latency
    ::umt_flow_repair_timing {*}$args -max_buffer_percent 50
  }
}
