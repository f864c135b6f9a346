# recovery and removal of the routed design at each corner, and the worst release of rst_ni
# into a reset pin, a macro's rst_ni arc or the reset pin of a cut-out unit
proc umt_reset_line {file tag paths} {
  if {[llength $paths] == 0} {
    puts $file "$tag none"
    return
  }
  set worst [lindex $paths 0]
  foreach path $paths {
    if {[get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  puts $file [format "%s %.2f %s %s" $tag [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
}

# An unknown path group selects every path, so the group is searched only where there are
# reset pins.
set umt_reset_file [open $::env(REPORTS_DIR)/6_reset.rpt w]
set umt_reset_port [get_ports -quiet rst_ni]
set umt_async_pins [llength [all_registers -async_pins]]
puts $umt_reset_file "umt_async_pins $umt_async_pins"
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set paths {}
    if {$umt_async_pins} {
      set paths [find_timing_paths -path_delay $delay -path_group asynchronous -scenes $corner]
    }
    umt_reset_line $umt_reset_file "umt_reset $corner $check" $paths
    if {[llength $umt_reset_port]} {
      umt_reset_line $umt_reset_file "umt_reset_release $corner $delay" \
        [find_timing_paths -path_delay $delay -from $umt_reset_port -group_path_count 1 \
           -scenes $corner]
    } else {
      puts $umt_reset_file "umt_reset_release $corner $delay no_port"
    }
  }
}
close $umt_reset_file

if {$umt_async_pins} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      report_checks -path_delay $delay -path_group asynchronous -scenes $corner \
        -fields {slew cap fanout} -digits 1 >> $::env(REPORTS_DIR)/6_reset.rpt
    }
  }
}
