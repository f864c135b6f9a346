# units are picoseconds, as in the ASAP7 libraries
set clk_period 1740
set clk_port_name clk_i

set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min -20

create_clock -name clk_i -period $clk_period [get_ports $clk_port_name]

set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay -clock clk_i -max $input_delay_max $data_inputs
set_input_delay -clock clk_i -min $input_delay_min $data_inputs
set_output_delay -clock clk_i -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]
