-Idv/tb
-Idv/model
dv/tb/umt_if.sv
dv/tb/umt_tb.sv
dv/tb/umt_exit.cpp
