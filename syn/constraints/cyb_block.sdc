# Boundary constraints of one Cayambe-SDFEC unit, ASAP7 (ps, fF)

set clock_period 2083.0

# 480 MHz
create_clock -name clk -period $clock_period [get_ports clk_i]

# Some units also take the gated copy of clk_i that advances the pipeline.
# We time it as a second clock of the same period and phase, so paths
# between the two are checked in full.
set tick_port [get_ports -quiet clk_tick_i]
if {[llength $tick_port] > 0} {
  create_clock -name clk_tick -period $clock_period $tick_port
}

# Jitter plus the skew that the missing clock tree will add
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Port budgets
#
# Every unit boundary is registered on both sides, so a port sees a flop of
# the neighbouring unit and the wire between the two. We give that wire 600 ps
# of the period at the slow corner on either side. The minimum input delay is
# the fastest clock-to-output of a flop with no wire, and the minimum output
# delay is minus the hold time of the flop that receives the port.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max 600 $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min -10 [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
