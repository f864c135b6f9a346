# units are picoseconds and femtofarads, as in the ASAP7 libraries
set clk_period 1740
set clk_port_name clk_i
set reset_port_name rst_ni

set input_delay_max 600
set input_delay_min 20
set output_delay_max 600
set output_delay_min -50

# The release of rst_ni crosses one glue or parent level of the layout per step of depth, and
# each level is given reset_step of it. A run at depth k sees rst_ni at 600 + k x reset_step,
# and a glue run must bring it to the reset pin of a cut-out unit by 600 + (k + 1) x reset_step.
# The glue of umt_crc took about 100 ps at the slow corner from rst_ni to the reset pin of
# umt_crc_paths, most of it in hold buffers, and four levels leave the deepest unit 540 ps
# for its own reset tree and recovery time.
set reset_step 150
set reset_level 0
if {[info exists ::env(UMT_RESET_LEVEL)] && $::env(UMT_RESET_LEVEL) ne ""} {
  set reset_level $::env(UMT_RESET_LEVEL)
}

# drive and load. The wire capacitance is that of M2 to M7 in the platform's RC table,
# weighted by the routed lengths of the glue nets of umt_top on each layer. The unit wire is
# the longest routed net between two unit pins in the layout of umt_top (186 um), because
# every output of a unit run takes the same load (the 95th percentile is 107 um).
set driving_cell BUFx2_ASAP7_75t_R
set pin_load 0.51
set wire_cap_per_um 0.172
set block_wire_um 50
set unit_wire_um 186
set reset_slew 210

create_clock -name clk_i -period $clk_period [get_ports $clk_port_name]

# the port delays refer to a virtual copy of the clock. Its latency is zero in synthesis and
# placement, so budgets are those of the ideal clock. Once a layout run has its clock tree,
# the source latency of clk_port is set to the tree's smallest insertion delay at a register
# (pnr_repair.tcl), because the register behind a unit port in the block sits on the same
# tree. Without it every registered input needs hold buffers for the whole insertion delay.
create_clock -name clk_port -period $clk_period

set data_inputs [delete_from_list [all_inputs] [get_ports "$clk_port_name $reset_port_name"]]
set reset_input [get_ports $reset_port_name]

set_input_delay -clock clk_port -max $input_delay_max $data_inputs
set_input_delay -clock clk_port -min $input_delay_min $data_inputs
if {[llength $reset_input]} {
  set_input_delay -clock clk_port -max [expr {$input_delay_max + $reset_level * $reset_step}] \
    $reset_input
  set_input_delay -clock clk_port -min $input_delay_min $reset_input
}

# the reset pins of the units that a glue run cuts out
set reset_outputs [get_ports -quiet *__$reset_port_name]
set data_outputs [delete_from_list [all_outputs] $reset_outputs]

set_output_delay -clock clk_port -max $output_delay_max $data_outputs
set_output_delay -clock clk_port -min $output_delay_min $data_outputs
if {[llength $reset_outputs]} {
  set_output_delay -clock clk_port \
    -max [expr {$clk_period - $input_delay_max - ($reset_level + 1) * $reset_step}] $reset_outputs
}

# port classes. A glue run names the pins of its cut-out units <instance>__<pin>, and the
# other ports of umt_top are block ports.
set cut_inputs {}
foreach port $data_inputs {
  if {[string first __ [get_full_name $port]] >= 0} {
    lappend cut_inputs $port
  }
}
set cut_outputs {}
set block_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  if {[string first __ [get_full_name $port]] >= 0} {
    lappend cut_outputs $port
  } elseif {[current_design] eq "umt_top"} {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# A pin of a cut-out unit, its reset pin among them, faces that unit, so its minimum delay
# mirrors the unit's own run. The glue counts on the 50 ps of hold that the unit guarantees
# at its outputs and gives the unit the 20 ps that it assumes at its inputs. A glue wire
# between two units then needs no hold buffer and leaves their 30 ps untouched.
if {[llength $cut_inputs]} {
  set_input_delay -clock clk_port -min [expr {-$output_delay_min}] $cut_inputs
}
if {[llength $cut_outputs]} {
  set_output_delay -clock clk_port -min [expr {-$input_delay_min}] $cut_outputs
}

# Every data input is driven as by the port buffer of the neighbouring unit or of the peer
# block, which the flow sizes like a BUFx2.
if {[llength $data_inputs]} {
  set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs
}

# A block output drives the peer's input pin over a short wire beside the block.
if {[llength $block_outputs]} {
  set_load [expr {$pin_load + $block_wire_um * $wire_cap_per_um}] $block_outputs
}

# A unit output drives a glue wire of umt_top or umt_engine to the next unit's port buffer.
if {[llength $unit_outputs]} {
  set_load [expr {$pin_load + $unit_wire_um * $wire_cap_per_um}] $unit_outputs
}

# A glue run routes the wire to the pin of a cut-out unit itself, so the pin carries only the
# input of that unit's port buffer.
if {[llength $cut_outputs]} {
  set_load $pin_load $cut_outputs
}

# The reset net has no buffer before placement, and a driving cell would see every reset pin
# of the design on one net. The timing runs of make synth therefore give rst_ni the slew that
# the reset tree of a layout run gives its flops (up to 210 ps at the slow corner in the glue
# of umt_crc). A layout run buffers the net, so there rst_ni is driven like any unit input.
if {[llength $reset_input] && [info exists ::env(UMT_STA_TOP)]} {
  set_input_transition $reset_slew $reset_input
} elseif {[llength $reset_input]} {
  set_driving_cell -lib_cell $driving_cell -pin Y $reset_input
}
