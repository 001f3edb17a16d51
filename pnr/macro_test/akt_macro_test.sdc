# Layout test of the register-file macros, 400 MHz

create_clock -name clk -period 2500 [get_ports clk]
set_input_delay -clock clk 750 [get_ports din]
set_output_delay -clock clk 750 [get_ports dout]
