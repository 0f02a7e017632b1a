# Ansan-DCU constraints, one clock near 480 MHz (ASAP7 times are in ps)

set clock_period 2080

create_clock -name clk_i -period $clock_period [get_ports clk_i]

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
