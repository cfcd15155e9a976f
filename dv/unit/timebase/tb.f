-F ../../../rtl/vp_timebase.f
vp_timebase_tb.sv
timebase_model.cpp
tb_timebase.cpp
--top-module vp_timebase_tb
