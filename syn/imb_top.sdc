# 64 MHz system clock
create_clock -name clk -period 15.625 [get_ports clk_i]

# 0.3 ns of source jitter and 1.2 ns of margin for the wires and repair that synthesis cannot see,
# about 10% of the period in all. The layout flow reads this file too, so routed paths are also
# timed against 1.5 ns, 1.2 ns more than the jitter alone. Hold compares one edge with itself and
# takes none.
set_clock_uncertainty -setup 1.5 [get_clocks clk]

# port groups
set apb_inputs [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set stream_inputs [get_ports {s_axis_tvalid_i s_axis_tdata_i* s_axis_tuser_i* s_axis_tlast_i}]
set ready_input [get_ports m_axis_tready_i]
set reset_input [get_ports rst_ni]
set apb_outputs [get_ports {prdata_o* pready_o pslverr_o}]
set irq_output [get_ports irq_o]
set stream_outputs [get_ports {s_axis_tready_o m_axis_tvalid_o m_axis_tdata_o* m_axis_tlast_o}]

# the APB bridge registers its request and decodes the select in front of the block,
# so 6.0 ns of the period is left to it and the top-level wiring
set_input_delay -clock clk -max 6.0 $apb_inputs
# the shortest launch is the clock-to-output time of the bridge flops, with no logic
set_input_delay -clock clk -min 0.3 $apb_inputs

# the syndrome aggregator drives the stream from its output register across the top level;
# 6.0 ns covers the clock-to-output time and the repeated wire to the block edge
set_input_delay -clock clk -max 6.0 $stream_inputs
# a register placed next to the block edge, clock-to-output time only
set_input_delay -clock clk -min 0.3 $stream_inputs

# the decision consumer forms TREADY from its own FIFO state in front of a register
set_input_delay -clock clk -max 6.0 $ready_input
set_input_delay -clock clk -min 0.3 $ready_input

# the reset is released by the integrator's synchronizer on clk and then distributed at
# the top level; recovery and removal of the block's flops are timed from these figures
set_input_delay -clock clk -max 6.0 $reset_input
set_input_delay -clock clk -min 0.3 $reset_input

# the bridge registers PRDATA, PREADY and PSLVERR behind its read multiplexer,
# which takes up to 6.0 ns with the top-level wire
set_output_delay -clock clk -max 6.0 $apb_outputs
# the bridge flops need 0.2 ns of hold after the edge
set_output_delay -clock clk -min -0.2 $apb_outputs

# the interrupt controller synchronizes and combines the interrupt lines of several blocks
set_output_delay -clock clk -max 6.0 $irq_output
set_output_delay -clock clk -min -0.2 $irq_output

# both stream peers register the handshake and data behind their own input logic
set_output_delay -clock clk -max 6.0 $stream_outputs
# their flops need 0.2 ns of hold after the edge
set_output_delay -clock clk -min -0.2 $stream_outputs

# load of a top-level wire and one receiving flop
set_load 0.02 [all_outputs]
