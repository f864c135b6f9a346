# one unit macro in the middle of the core, so that each of its four pin edges faces a
# channel of the same width. The macro blocks M1 to M5, and against the core edge, where the
# flow's placer put the macros of other blocks, its pins and the ports behind it share a
# channel no wider than the halo.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
if {[llength $macros] != 1} {
  error "macro middle: [llength $macros] macros, the script takes one"
}
set inst [lindex $macros 0]
set master [$inst getMaster]

# corner on the site grid, so that the rows are cut evenly on both sides
set site [[lindex [$block getRows] 0] getSite]
set site_x [$site getWidth]
set site_y [$site getHeight]
set x [expr {[$core xMin] + ([$core dx] - [$master getWidth]) / 2 / $site_x * $site_x}]
set y [expr {[$core yMin] + ([$core dy] - [$master getHeight]) / 2 / $site_y * $site_y}]

set channel [expr {min($x - [$core xMin], $y - [$core yMin], \
  [$core xMax] - $x - [$master getWidth], [$core yMax] - $y - [$master getHeight])}]
if {$channel < 5.0 * $dbu} {
  error "macro middle: [format %.1f [expr {double($channel) / $dbu}]] um channels, the core is too small"
}
puts "macro middle: [$inst getName] ([$master getName]),\
  [format %.2f [expr {double($channel) / $dbu}]] um channels"

place_macro -macro_name [$inst getName] -orientation R0 \
  -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
