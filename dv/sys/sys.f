-F ../../rtl/vp_top.f
-CFLAGS -std=c++17
sys.vlt
harness.cpp
testbench.cpp
main.cpp
tests_self.cpp
tests_lock.cpp
tests_frames.cpp
tests_output.cpp
tests_respread.cpp
tests_range_pulses.cpp
tests_chain.cpp
tests_chain_more.cpp
tests_power.cpp
tests_cal.cpp
tests_review.cpp
tests_cover.cpp
tests_link_edge.cpp
tests_chain4.cpp
tests_chain8.cpp
tests_range.cpp
tests_soak.cpp
tests_regs.cpp
tests_period.cpp
tests_cal_timing.cpp
tests_corners.cpp
tests_step_window.cpp
tests_chain_end.cpp
chain_end.cpp
tests_fit.cpp
../model/frame_codec.cpp
../model/servo_ref.cpp
../model/pulse_model.cpp
../model/block_model.cpp
../model/loop_model.cpp
--top-module vp_top
