+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_pm_sort_order.sv
rtl/umt_pm_sort_merge.sv
rtl/umt_pm_sort.sv
dv/unit/pm_sort/umt_pm_sort_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
