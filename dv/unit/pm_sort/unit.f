+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_pm_sort.sv
dv/unit/pm_sort/umt_pm_sort_tb.sv
