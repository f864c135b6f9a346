# routed design, timed at both corners with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr report: $spef is missing"
}
read_spef $spef

# cells, macros and area
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_WELLTAP CORE_SPACER} || [$master isEndCap]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "UMT_PNR cells %d macros %d area_um2 %.1f core_um2 %.1f utilization_pct %.1f" \
  $cells $macros $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]

# signal nets with more than one pin, with and without wires
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "UMT_PNR routed_nets $routed unrouted_nets $unrouted"

set period [get_property [get_clocks clk_i] period]
puts [format "UMT_PNR clock_period %.1f" $period]

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set setup_tns [sta::total_negative_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set hold_tns [sta::total_negative_slack -min -corner $corner]
  puts [format "UMT_PNR corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
    $corner $setup $setup_tns $hold $hold_tns]
}

# the worst failing endpoints of each corner and check, for the designer of the unit
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set paths [find_timing_paths -path_delay $check -scenes $corner -sort_by_slack \
      -group_path_count 20 -endpoint_path_count 1 -slack_max -0.001]
    foreach path $paths {
      puts [format "UMT_PNR_PATH %s %s %.1f %s %s" $corner $check [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
puts "UMT_PNR done"
