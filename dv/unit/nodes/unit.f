+incdir+rtl
rtl/umt_pkg.sv
rtl/umt_nodes_sum.sv
rtl/umt_nodes_least.sv
rtl/umt_nodes_pattern.sv
rtl/umt_nodes.sv
dv/unit/nodes/umt_nodes_tb.sv
