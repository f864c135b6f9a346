# power grid of a run with unit macros or of a unit that a parent places. Each level ends
# its straps one layer below the level above, which straps over it and drops vias onto
# its top straps: a block of standard cells on M5, a block with unit macros on M6, and a
# parent on M7.
set block [expr {[env_var_exists_and_non_empty UMT_BLOCK] && $::env(UMT_BLOCK) eq "1"}]

# unit macros by the layer of their power pins, ram macros apart
set ram_masters {}
set unit_masters [dict create M5 {} M6 {}]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$master getName]
  if {[string match fake* $name]} {
    lappend ram_masters $name
    continue
  }
  set layer ""
  foreach mpin [[$master findMTerm VDD] getMPins] {
    foreach box [$mpin getGeometry] {
      set layer [[$box getTechLayer] getName]
    }
  }
  if {![dict exists $unit_masters $layer]} {
    error "power grid: macro $name has its power pins on '$layer', not on M5 or M6"
  }
  dict lappend unit_masters $layer $name
}
foreach layer {M5 M6} {
  dict set unit_masters $layer [lsort -unique [dict get $unit_masters $layer]]
}
set ram_masters [lsort -unique $ram_masters]
set has_units [expr {[llength [dict get $unit_masters M5]] + [llength [dict get $unit_masters M6]] > 0}]

if {$block && !$has_units} {
  source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
} else {
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
  add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
  set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

  if {$block} {
    define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
  } else {
    define_pdn_grid -name {top} -voltage_domains {CORE}
  }
  add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
    -offset {1.50}
  add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
    -offset {1.504}
  add_pdn_connect -grid {top} -layers {M1 M2}
  add_pdn_connect -grid {top} -layers {M2 M5}
  add_pdn_connect -grid {top} -layers {M5 M6}
  if {!$block} {
    add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {4.32} \
      -offset {1.504}
    add_pdn_connect -grid {top} -layers {M6 M7}
  }

  # unit macros, reached from the straps one layer above their own
  foreach {layer above} {M5 M6 M6 M7} {
    set masters [dict get $unit_masters $layer]
    if {[llength $masters] == 0} {
      continue
    }
    if {$block && $layer eq "M6"} {
      error "power grid: a block holds only blocks of standard cells, not [join $masters {, }]"
    }
    define_pdn_grid -macro -cells $masters -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} \
      -name units_$layer
    add_pdn_connect -grid units_$layer -layers [list $layer $above]
  }
}

# ram macros, with their power pins on M4
if {[llength $ram_masters] > 0} {
  define_pdn_grid -macro -cells $ram_masters -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} \
    -name rams
  add_pdn_connect -grid rams -layers {M4 M5}
}
