+incdir+rtl
rtl/umt_pkg.sv
rtl/umt_nodes_sum.sv
rtl/umt_nodes_least.sv
rtl/umt_nodes_pattern.sv
rtl/umt_nodes.sv
dv/unit/nodes/umt_nodes_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
