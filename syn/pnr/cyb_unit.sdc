# Layout constraints of one Cayambe-SDFEC unit, ASAP7 (ps, fF)

set clock_period 2083.0

# 480 MHz
create_clock -name clk -period $clock_period [get_ports clk_i]

# The tick clock is a gated copy of clk_i at the top. Here it is a port of
# its own with its own tree, and paths between the two clocks are timed.
set tick_port [get_ports -quiet clk_tick_i]
if {[llength $tick_port] > 0} {
  create_clock -name clk_tick -period $clock_period $tick_port
}

# Jitter only, since the trees are built
set_clock_uncertainty -setup 30 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Port budgets
#
# Both sides of a unit boundary are registered. A port sees a flop of the
# neighbouring unit and 600 ps of wire at the slow corner. The minimum input
# delay is the fastest clock-to-output of a flop with no wire, and the
# minimum output delay is minus the hold time of the receiving flop.
#
# The delays count from the arrival of clk at the clock pin of one of our
# own registers (the first by name), at each corner and for setup and hold
# alike, so a port is timed against a neighbour whose tree is like ours.
# Before the tree is built that arrival is the ideal edge. A virtual clock
# with the tree's latency as source latency would carry one value across
# both corners, and then every input misses hold at WC by the gap between
# the WC and BC trees. Inputs that tick registers take are timed from clk
# too. The tick tree sits behind a clock gate at the top and arrives later,
# which is the harder case for hold at those inputs.
set data_inputs [all_inputs -no_clocks]
set reference_pins [lsort [lmap pin [all_registers -clock clk -clock_pins] {get_full_name $pin}]]
if {[llength $reference_pins] == 0} {
  error "no register on clk to time the ports from"
}
set reference_pin [get_pins [lindex $reference_pins 0]]

set_input_delay -clock clk -reference_pin $reference_pin -max 600 $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin -min 20 $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max 600 [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min -10 [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset before placement
#
# The reset port comes from the synchronizer flop of the top and reaches
# every register of the unit. Until placement has buffered that net its
# delay means nothing, so only the data pins are timed. time_resets.tcl
# takes this exception off again before the clock tree is built.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
