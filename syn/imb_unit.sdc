# one unit synthesized on its own (imb_osd, for example), clocked by clk_i like the block
create_clock -name clk -period 15.625 [get_ports clk_i]

# source jitter and pre-layout margin, as for the block
set_clock_uncertainty -setup 1.5 [get_clocks clk]

set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

# unit ports face the flops and multiplexers of neighbouring units inside the block. each side of a
# port is given 6.0 ns, which leaves 2.1 ns after the uncertainty to a read that returns in the same
# cycle (a posterior word for a column output).
set_input_delay -clock clk -max 6.0 $unit_inputs
set_input_delay -clock clk -min 0.3 $unit_inputs
set_output_delay -clock clk -max 6.0 $unit_outputs
set_output_delay -clock clk -min -0.2 $unit_outputs

set_load 0.02 $unit_outputs
