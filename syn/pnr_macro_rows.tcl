# unit macros in two rows along the bottom and top of the core, one master to a row. The
# macros have pins on all four edges and block M1 to M5, so each row is spread with equal
# channels between its macros and to the core edges, and is set back from its edge by the
# same width.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

proc more_pins_on_top {master} {
  set top 0
  set bottom 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$mterm getBBox]
    if {[$box yMax] >= [$master getHeight]} {
      incr top
    } elseif {[$box yMin] <= 0} {
      incr bottom
    }
  }
  return [expr {$top >= $bottom}]
}

set rows [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend rows [$master getName] [list [$inst getName] $inst]
  }
}
if {[dict size $rows] != 2} {
  error "macro rows: [dict size $rows] macro masters, the script takes two"
}

# channel of each row from what its macros leave of the core width
set heights 0
set gaps {}
foreach name [lsort [dict keys $rows]] {
  set entries [lsort -dictionary -index 0 [dict get $rows $name]]
  dict set rows $name $entries
  set width 0
  set height 0
  foreach entry $entries {
    set master [[lindex $entry 1] getMaster]
    set width [expr {$width + [$master getWidth]}]
    set height [expr {max($height, [$master getHeight])}]
  }
  set gap [expr {([$core dx] - $width) / double([llength $entries] + 1)}]
  lappend gaps $gap
  set heights [expr {$heights + $height}]
}

set least [expr {5.0 * $dbu}]
set band [expr {[$core dy] - $heights - [lindex $gaps 0] - [lindex $gaps 1]}]
foreach gap $gaps {
  if {$gap < $least} {
    error "macro rows: [format %.1f [expr {$gap / $dbu}]] um channels, the core is too narrow"
  }
}
if {$band < [::tcl::mathfunc::max {*}$gaps]} {
  error "macro rows: [format %.1f [expr {$band / $dbu}]] um between the rows, the core is too low"
}

# the top or bottom edge with more pins looks at the logic between the rows
foreach name [lsort [dict keys $rows]] gap $gaps side {bottom top} {
  puts "macro rows: [llength [dict get $rows $name]] of $name along the $side,\
    [format %.2f [expr {$gap / $dbu}]] um channels"
  set x [expr {[$core xMin] + $gap}]
  foreach entry [dict get $rows $name] {
    set inst [lindex $entry 1]
    set master [$inst getMaster]
    if {$side eq "bottom"} {
      set y [expr {[$core yMin] + $gap}]
      set orient [expr {[more_pins_on_top $master] ? "R0" : "MX"}]
    } else {
      set y [expr {[$core yMax] - $gap - [$master getHeight]}]
      set orient [expr {[more_pins_on_top $master] ? "MX" : "R0"}]
    }
    place_macro -macro_name [lindex $entry 0] -orientation $orient \
      -location [list [expr {$x / $dbu}] [expr {$y / $dbu}]]
    set x [expr {[[$inst getBBox] xMax] + $gap}]
  }
}
