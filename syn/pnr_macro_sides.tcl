# unit macros block M1 to M5 and have pins on their edges, so every edge of a macro gets a
# channel: two lines along opposite core edges, spread with equal channels and set back
# from the edge by the same width
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

proc face_pins {master} {
  set faces [dict create left 0 right 0 bottom 0 top 0]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$mterm getBBox]
    if {[$box yMax] >= [$master getHeight]} {
      dict incr faces top
    } elseif {[$box yMin] <= 0} {
      dict incr faces bottom
    } elseif {[$box xMin] <= 0} {
      dict incr faces left
    } else {
      dict incr faces right
    }
  }
  return $faces
}

set masters [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend masters [$master getName] [list [$inst getName] $inst]
  }
}

# two masters take a line each, and one master is split over both
set lines {}
switch [dict size $masters] {
  1 {
    set entries [lsort -dictionary -index 0 [lindex [dict values $masters] 0]]
    set half [expr {([llength $entries] + 1) / 2}]
    if {$half == [llength $entries]} {
      error "macro sides: one macro, the script takes two or more"
    }
    lappend lines [lrange $entries 0 [expr {$half - 1}]] [lrange $entries $half end]
  }
  2 {
    foreach name [lsort [dict keys $masters]] {
      lappend lines [lsort -dictionary -index 0 [dict get $masters $name]]
    }
  }
  default {
    error "macro sides: [dict size $masters] macro masters, the script takes one or two"
  }
}

# rows when the top and bottom edges carry more pins, else columns
set across 0
set along 0
foreach name [dict keys $masters] {
  set faces [face_pins [[lindex [dict get $masters $name] 0 1] getMaster]]
  incr across [expr {[dict get $faces top] + [dict get $faces bottom]}]
  incr along [expr {[dict get $faces left] + [dict get $faces right]}]
}
set rows [expr {$across >= $along}]
if {$rows} {
  set length [$core dx]
  set depth [$core dy]
  set sides {bottom top}
} else {
  set length [$core dy]
  set depth [$core dx]
  set sides {left right}
}

# channel of each line from what its macros leave of the core edge
set depths 0
set gaps {}
foreach entries $lines {
  set used 0
  set deepest 0
  foreach entry $entries {
    set master [[lindex $entry 1] getMaster]
    if {$rows} {
      set used [expr {$used + [$master getWidth]}]
      set deepest [expr {max($deepest, [$master getHeight])}]
    } else {
      set used [expr {$used + [$master getHeight]}]
      set deepest [expr {max($deepest, [$master getWidth])}]
    }
  }
  lappend gaps [expr {($length - $used) / double([llength $entries] + 1)}]
  set depths [expr {$depths + $deepest}]
}

set least [expr {5.0 * $dbu}]
set band [expr {$depth - $depths - [lindex $gaps 0] - [lindex $gaps 1]}]
foreach gap $gaps {
  if {$gap < $least} {
    error "macro sides: [format %.1f [expr {$gap / $dbu}]] um channels, the core is too small"
  }
}
if {$band < [::tcl::mathfunc::max {*}$gaps]} {
  error "macro sides: [format %.1f [expr {$band / $dbu}]] um between the lines, the core is too small"
}

# the pin face of each macro looks at the logic between the lines
foreach entries $lines gap $gaps side $sides {
  puts "macro sides: [llength $entries] macros along the $side,\
    [format %.2f [expr {$gap / $dbu}]] um channels"
  set offset $gap
  foreach entry $entries {
    set inst [lindex $entry 1]
    set master [$inst getMaster]
    set faces [face_pins $master]
    set top_heavy [expr {[dict get $faces top] >= [dict get $faces bottom]}]
    set left_heavy [expr {[dict get $faces left] >= [dict get $faces right]}]
    switch $side {
      bottom {
        set x [expr {[$core xMin] + $offset}]
        set y [expr {[$core yMin] + $gap}]
        set orient [expr {$top_heavy ? "R0" : "MX"}]
      }
      top {
        set x [expr {[$core xMin] + $offset}]
        set y [expr {[$core yMax] - $gap - [$master getHeight]}]
        set orient [expr {$top_heavy ? "MX" : "R0"}]
      }
      left {
        set x [expr {[$core xMin] + $gap}]
        set y [expr {[$core yMin] + $offset}]
        set orient [expr {$left_heavy ? "MY" : "R0"}]
      }
      right {
        set x [expr {[$core xMax] - $gap - [$master getWidth]}]
        set y [expr {[$core yMin] + $offset}]
        set orient [expr {$left_heavy ? "R0" : "MY"}]
      }
    }
    place_macro -macro_name [lindex $entry 0] -orientation $orient \
      -location [list [expr {$x / $dbu}] [expr {$y / $dbu}]]
    set box [$inst getBBox]
    if {$rows} {
      set offset [expr {[$box xMax] - [$core xMin] + $gap}]
    } else {
      set offset [expr {[$box yMax] - [$core yMin] + $gap}]
    }
  }
}
