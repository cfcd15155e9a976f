# =============================================================================
# constraints.sdc : timing constraints of vp_top at 480 MHz
# =============================================================================

# Clock, in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup and hold margins. Hold compares two paths from the same clock edge, so
# the period jitter in the setup margin does not apply to it. The hold margin
# covers only what the propagated tree does not show.
set setup_uncertainty 50
set hold_uncertainty  20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty [get_clocks clk]

# Ports other than the clock and the asynchronous inputs. rst_ni is released
# synchronously to clk_i, so it is timed as a synchronous input.
set async_inputs [get_ports {up_rx_i dn_rx_i fault_i*}]
set sync_inputs  [delete_from_list [all_inputs] [concat [get_ports clk_i] $async_inputs]]

# Separate minimum and maximum delays on every port
set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $sync_inputs
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $sync_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk [all_outputs]

# Asynchronous inputs go to two-flop synchronizers, so they are timed against
# half a period
set_input_delay  -max [expr {0.50 * $clk_period}] -clock clk $async_inputs
set_input_delay  -min 0 -clock clk $async_inputs

# Transmitter launch skew
# Half the difference between the launch delays of dn_tx_o and up_tx_o stays
# in every calibrated hop delay (section 12.4 of the specification). Each
# delay runs from the clock edge through the tree, the flop and the output
# buffer to the pin, and its rising edge, which carries the timestamp, is
# bounded against the other's at every corner. One absolute window for both
# cannot be narrow, because the fast corner's delays are about half the slow
# corner's. A setup data check also loses the setup uncertainty, which does
# not apply to two edges launched by one clock edge, so the margin adds it
# back.
set tx_skew_max 50
foreach {related constrained} {up_tx_o dn_tx_o dn_tx_o up_tx_o} {
  set_data_check -rise_from [get_ports $related] -rise_to [get_ports $constrained] \
    -setup [expr {-($tx_skew_max + $setup_uncertainty)}]
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $sync_inputs

# Reset before placement
# rst_ni drives only the asynchronous set and reset pins, and its net has one
# driver and some 10,000 loads until the placer buffers it. Its recovery and
# removal paths are therefore cut here, so that synthesis and the floorplan's
# repairs time data pins only. The floorplan hook takes this exception back,
# and every later step and the sign-off time the reset in full.
set_false_path -from [get_ports rst_ni]
