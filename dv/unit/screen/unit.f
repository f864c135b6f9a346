+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_screen.sv
dv/unit/screen/umt_screen_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
