# 64 MHz core clock; the reset and I2C lines are asynchronous and go through synchronizers
create_clock -name clk -period 15.625 [get_ports clk_i]
set_input_delay -clock clk -max 5.0 [all_inputs]
set_input_delay -clock clk -min 1.0 [all_inputs]
set_output_delay -clock clk -max 5.0 [all_outputs]
set_output_delay -clock clk -min -1.0 [all_outputs]
set_false_path -from [get_ports {rst_ni scl_i sda_i}]
