-Wno-MODDUP
-F ../../../rtl/vp_carrier.f
-F ../../../rtl/vp_modulator.f
-F ../../../rtl/vp_gate_out.f
-F ../../../rtl/vp_protect.f
modgate.vlt
vp_modgate_tb.sv
modgate_model.cpp
tb_modgate.cpp
--top-module vp_modgate_tb
