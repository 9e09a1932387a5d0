# 96 MHz
set clock_period 10.417
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 0.3 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# The SoC side of each port is taken to use 40 percent of the cycle. Minimum delays model 0.4 ns
# of hold margin at the inputs and an external hold time of 0.2 ns at the outputs.
set input_ports [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk $input_ports
set_input_delay -min 0.4 -clock clk $input_ports
set_output_delay -max [expr {0.4 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min -0.2 -clock clk [all_outputs]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.02 [all_outputs]
