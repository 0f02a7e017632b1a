# Ansan-DCU constraints, one clock near 480 MHz (ASAP7 times are in ps, loads in fF).
# The same file serves full-size synthesis and the layout of the reduced configuration.

set clock_period 2080

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Setup uncertainty: 20 ps of cycle-to-cycle jitter of the chip's PLL and 30 ps for the skew of
# a clock tree that synthesis takes as ideal (the layout's trees of the reduced configuration
# spread by about that much across the block). It comes on top of the late derate that
# synthesis applies for what layout loses, and does not stand in for it.
set_clock_uncertainty -setup 50 [get_clocks clk_i]

# Hold uncertainty: jitter does not count on a hold check, which launches and captures on one
# edge, but the layout's clock tree is timed at one corner per check while the launching and
# the capturing branch can vary apart on the die. We keep 10 ps for that; the layout repairs
# hold with it at both corners.
set_clock_uncertainty -hold 10 [get_clocks clk_i]

# No net may switch slower than the cell library allows (320 ps on every pin of the ASAP7 RVT
# cells), so that synthesis sizes the buffer trees it builds to a load that the library's
# tables cover and the timing of its netlist does not rest on slews outside them.
set_max_transition 320 [current_design]

# Data ports, without the clock and the unbuffered reset
set data_inputs [get_ports -filter "direction == input && name != clk_i && name != rst_ni" *]
set data_outputs [all_outputs]

# The blocks around us launch and capture on flops of the same clock, with some logic and the
# wire to our edge, so we leave them 30% of the period (624 ps) on each side for setup.
# For hold we take the fastest neighbour, a flop wired straight to our pin. At the fast corner
# its clock-to-output delay is about 30 ps and its hold time about 9 ps, and we keep 10 ps of
# that for clock skew between the blocks. This gives 20 ps on inputs and -20 ps on outputs.
set_input_delay -max 624 -clock clk_i $data_inputs
set_input_delay -min 20 -clock clk_i $data_inputs
set_output_delay -max 624 -clock clk_i $data_outputs
set_output_delay -min -20 -clock clk_i $data_outputs

# Every data input is driven across the boundary by a neighbour's port buffer, a two-finger
# RVT buffer, so an input's transition grows with the load that our logic puts on it.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Every output drives the neighbour's port buffer (the A pin of a BUFx2_ASAP7_75t_R, about
# 0.51 fF) and the wire across the boundary to it, which we take as three more such pins. This
# gives 2.0 fF on every output.
set_load -pin_load 2.0 $data_outputs
