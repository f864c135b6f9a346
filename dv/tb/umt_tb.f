-Idv/tb
-Idv/model
dv/tb/umt_if.sv
dv/tb/umt_tb.sv
dv/tb/umt_exit.cpp
dv/tb/umt_sw_view.cpp
