-F ../../../rtl/vp_link_rx.f
vp_link_rx_tb.sv
link_model.cpp
tb_link_rx.cpp
--top-module vp_link_rx_tb
