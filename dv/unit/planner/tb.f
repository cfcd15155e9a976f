-F ../../../rtl/vp_planner.f
vp_planner_tb.sv
planner_model.cpp
tb_planner.cpp
--top-module vp_planner_tb
