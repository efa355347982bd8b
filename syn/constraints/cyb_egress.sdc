# Egress: the gated pipeline clock of the read register (ps)

# At the top this clock comes from clk_i through the clock gate, with the same
# period and edges, so paths between the two are timed as one clock.
create_clock -name clk_tick -period 2083.0 [get_ports clk_tick_i]
set_clock_uncertainty -setup 50 [get_clocks clk_tick]
set_clock_uncertainty -hold 10 [get_clocks clk_tick]
