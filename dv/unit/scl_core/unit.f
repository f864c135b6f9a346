+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_nodes_sum.sv
rtl/umt_nodes_least.sv
rtl/umt_nodes_pattern.sv
rtl/umt_nodes.sv
rtl/umt_pm_sort_order.sv
rtl/umt_pm_sort_merge.sv
rtl/umt_pm_sort.sv
rtl/umt_scl_pe_chan.sv
rtl/umt_scl_pe_mem.sv
rtl/umt_scl_pe_lanes.sv
rtl/umt_scl_pe_path.sv
rtl/umt_scl_pe_xbar.sv
rtl/umt_scl_pe.sv
rtl/umt_psum_group.sv
rtl/umt_psum_info.sv
rtl/umt_psum.sv
rtl/umt_scl_ctrl.sv
rtl/umt_scl_core_beta.sv
rtl/umt_scl_core.sv
dv/unit/scl_core/umt_scl_core_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
