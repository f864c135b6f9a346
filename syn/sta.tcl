# post-synthesis timing at the slow corner
foreach lib $::env(UMT_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(UMT_STA_NETLIST)
link_design $::env(UMT_STA_TOP)
read_sdc $::env(UMT_ROOT)/syn/constraint.sdc

# The reset net is unbuffered before placement, so its recovery paths are left to the placed design.
set_false_path -from [get_ports rst_ni]

report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} -digits 1
set worst [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set endpoints [sta::endpoint_violation_count max]
puts [format "UMT_TIMING worst_setup_slack_ps %.1f tns_ps %.1f violating_endpoints %d" \
  $worst $tns $endpoints]

# every endpoint, so that paths into and out of the RAM macros count as register paths
set paths [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count $::env(UMT_STA_PATHS) -endpoint_path_count 1]
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "UMT_PATH %.1f %s %s" [get_property $path slack] $start $end]
}
puts "UMT_PATH_END [llength $paths]"
