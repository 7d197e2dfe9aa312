# 64 MHz system clock
create_clock -name clk -period 15.625 [get_ports clk_i]
set_clock_uncertainty 0.3 [get_clocks clk]

# ports are registered on the far side; allow 40% of the period outside the block
set input_ports [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
                           s_axis_tvalid_i s_axis_tdata_i* s_axis_tuser_i* s_axis_tlast_i m_axis_tready_i}]
set_input_delay -clock clk -max 6.0 $input_ports
set_input_delay -clock clk -min 0.5 $input_ports
set_output_delay -clock clk -max 6.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# the reset is released synchronously by the integrator
set_input_delay -clock clk -max 6.0 [get_ports rst_ni]
set_input_delay -clock clk -min 0.5 [get_ports rst_ni]

set_load 0.02 [all_outputs]
