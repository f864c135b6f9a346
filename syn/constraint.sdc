# units are picoseconds, as in the ASAP7 libraries
set clk_period 1740
set clk_port_name clk_i

set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min -20

create_clock -name clk_i -period $clk_period [get_ports $clk_port_name]

# the port delays refer to a virtual copy of the clock. Its latency is zero in synthesis and
# placement, so budgets are those of the ideal clock. Once a layout run has its clock tree,
# the source latency of clk_port is set to the tree's smallest insertion delay at a register
# (pnr_repair.tcl), because the register behind a unit port in the block sits on the same
# tree. Without it every registered input needs hold buffers for the whole insertion delay.
create_clock -name clk_port -period $clk_period

set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay -clock clk_port -max $input_delay_max $data_inputs
set_input_delay -clock clk_port -min $input_delay_min $data_inputs
set_output_delay -clock clk_port -max $output_delay_max [all_outputs]
set_output_delay -clock clk_port -min $output_delay_min [all_outputs]
