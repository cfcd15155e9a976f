-F ../../../rtl/vp_servo.f
vp_servo_tb.sv
servo_model.cpp
tb_servo.cpp
--top-module vp_servo_tb
