# 96 MHz core clock
create_clock -name clk_i -period 10.417 [get_ports clk_i]

# Jobs, core ends and guard flags come from registers of the neighbouring units
set_input_delay 3.0 -clock clk_i [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 3.0 -clock clk_i [all_outputs]

# Reset is unbuffered until placement
set_false_path -from [get_ports rst_ni]
