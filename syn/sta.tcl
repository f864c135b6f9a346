# post-synthesis timing of one part at the slow and the fast corner
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(UMT_STA_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}

# own netlist, sub-part netlists and sub-part timing models, one model per corner
set link [open $::env(UMT_STA_LINK)]
foreach line [split [read $link] "\n"] {
  switch -- [lindex $line 0] {
    netlist { read_verilog [lindex $line 1] }
    model {
      foreach corner {WC BC} {
        read_liberty -corner $corner [lindex $line 1]_$corner.lib
      }
    }
    "" {}
    default { error "unknown link line: $line" }
  }
}
close $link
link_design -no_black_boxes $::env(UMT_STA_TOP)
read_sdc $::env(UMT_ROOT)/syn/constraint.sdc
puts "UMT_INSTANCES [llength [get_cells -hierarchical *]]"
set sta_recovery_removal_checks_enabled 1

# The model turns the recovery and removal checks behind rst_ni into setup and hold arcs of
# its rst_ni pin, so the parent times the release into the part.
if {$::env(UMT_STA_MODEL) ne ""} {
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(UMT_STA_TOP)_model \
      -cell_name $::env(UMT_STA_TOP) $::env(UMT_STA_MODEL)_$corner.lib
  }
}

# Below the top only register paths count, because the parent times the part's ports
# through its netlist or its model.
if {!$::env(UMT_STA_PORTS)} {
  set_false_path -from [delete_from_list [all_inputs] [get_ports clk_i]]
  set_false_path -to [all_outputs]
}

proc logic_depth {path} {
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  # the launching register's output is no logic
  if {[string first / [get_full_name [get_property $path startpoint]]] >= 0} {
    incr depth -1
  }
  return $depth
}

proc path_line {tag path} {
  format "%s %.1f %d %s %s" $tag [get_property $path slack] [logic_depth $path] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]
}

# lines of the paths of the register and port clocks, without the recovery and removal
# checks of the asynchronous group, sorted by slack. Each search frees the paths of the one
# before, so every path is printed to its line at once.
proc data_lines {tag delay count args} {
  set found {}
  foreach group {clk_i clk_port} {
    foreach path [find_timing_paths -path_delay $delay -path_group $group -sort_by_slack \
                    -group_path_count $count {*}$args] {
      lappend found [list [get_property $path slack] [path_line $tag $path]]
    }
  }
  set lines {}
  foreach entry [lsort -real -index 0 $found] {
    lappend lines [lindex $entry 1]
  }
  return $lines
}

# the worst path through the given points, or none
proc worst_line {tag points} {
  set found [data_lines $tag max 1 {*}$points]
  if {[llength $found]} {
    puts [lindex $found 0]
  } else {
    puts "$tag none"
  }
}

# the worst release of rst_ni, into a reset pin or a model's rst_ni arc, or none
proc reset_line {tag delay} {
  set worst ""
  set reset [get_ports -quiet rst_ni]
  if {[llength $reset]} {
    foreach path [find_timing_paths -path_delay $delay -from $reset -group_path_count 1] {
      if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
        set worst $path
      }
    }
  }
  if {$worst ne ""} {
    puts [path_line $tag $worst]
  } elseif {[llength $reset]} {
    puts "$tag none"
  } else {
    puts "$tag no_port"
  }
}

proc totals_line {tag check delay} {
  puts [format "%s worst_%s_slack_ps %.1f tns_ps %.1f violating_endpoints %d" $tag $check \
    [sta::worst_slack -$delay] [sta::total_negative_slack -$delay] \
    [sta::endpoint_violation_count $delay]]
}

# every check at both corners, the totals over both corners and every check of their kind
report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} -digits 1
totals_line UMT_TIMING setup max
report_checks -path_delay min -group_path_count 1 -fields {slew cap fanout} -digits 1
totals_line UMT_HOLD hold min

# release of rst_ni
reset_line "UMT_RESET recovery" max
reset_line "UMT_RESET removal" min

# named paths, in the part that holds their registers
set calc [get_cells -hierarchical -quiet {*calc_a_q* *calc_b_q*}]
set stage_memories [get_cells -hierarchical -quiet *mem_q*]
set tick [get_cells -quiet slot_tick_q*]
set table_enables [get_pins -quiet u_regs/u_tables/*_we_i]
set groups {}
if {[llength $calc]} {
  lappend groups scl_read_stage [list -to $calc]
  if {[llength $stage_memories]} {
    lappend groups scl_calc_stage [list -from $calc -to $stage_memories]
  } else {
    puts "UMT_GROUP scl_calc_stage none"
  }
}
if {[llength $tick] && [llength $table_enables]} {
  lappend groups slot_tick_to_tables [list -from $tick -through $table_enables]
}
foreach {name points} $groups {
  report_checks -path_delay max {*}$points -fields {fanout} -digits 1
  worst_line "UMT_GROUP $name" $points
}

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
if {$::env(UMT_STA_PORTS)} {
  foreach {name points} [list input [list -from $data_inputs] output [list -to [all_outputs]]] {
    worst_line "UMT_PORT $name" $points
  }

  # port to port. A registered unit has none, which the summary accepts only from the report.
  set points [list -from $data_inputs -to [all_outputs]]
  puts "UMT_CHECKS input_to_output"
  report_checks -path_delay max {*}$points -fields {fanout} -digits 1
  worst_line "UMT_PORT input_to_output" $points
}

# every endpoint, so that paths into and out of the RAM macros count as register paths
set lines [data_lines UMT_PATH max $::env(UMT_STA_PATHS) -endpoint_path_count 1]
foreach line $lines {
  puts $line
}
puts "UMT_PATH_END [llength $lines]"

# The list above keeps the worst path of each endpoint, which at the top starts at a port
# wherever a port reaches the register. The register paths are therefore listed again with
# the ports false.
if {$::env(UMT_STA_PORTS)} {
  set_false_path -from [delete_from_list [all_inputs] [get_ports clk_i]]
  set_false_path -to [all_outputs]
  puts "UMT_CHECKS register"
  report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
  totals_line UMT_REG_HOLD hold min
  set lines [data_lines UMT_REG_PATH max $::env(UMT_STA_PATHS) -endpoint_path_count 1]
  foreach line $lines {
    puts $line
  }
  puts "UMT_REG_PATH_END [llength $lines]"
}
