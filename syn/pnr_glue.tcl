# parent laid out alone: every black-boxed unit instance is cut out and its
# pins become ports of the parent, named after the instance
set top $::env(DESIGN_NAME)
set cells {}
foreach module $::env(SYNTH_BLACKBOXES) {
  foreach cell [yosys tee -q -s result.string select -list $top/t:$module] {
    set name [lindex [split $cell /] end]
    set simple [regsub -all {[^A-Za-z0-9_]} $name _]
    if {$simple ne $name} {
      yosys cd $top
      yosys rename $name $simple
      yosys cd ..
    }
    lappend cells $top/c:$simple
  }
}
if {[llength $cells] == 0} {
  error "pnr glue: no instance of $::env(SYNTH_BLACKBOXES) in $top"
}
yosys expose -evert -sep __ {*}$cells

# The clock pin of a cut-out unit is dropped, because the block's clock tree is not laid
# out by any run and the ports refer to the run's own tree. The reset pin stays an output,
# so that the run times its part of the reset net to the unit with the unit's budget.
yosys delete -port $top/o:*__clk_i
yosys opt_clean -purge
