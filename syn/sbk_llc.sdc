# 96 MHz
set clock_period 10.417
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 0.3 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# The SoC side of each port is taken to use 40 percent of the cycle. Minimum delays model 0.4 ns
# of hold margin at the inputs and an external hold time of 0.2 ns at the outputs.
set io_share 0.4
set input_max [expr {$io_share * $clock_period}]
set output_max [expr {$io_share * $clock_period}]
set input_min 0.4
set output_min -0.2

# every input but the clock, every output
# The clock port is the one exception: it carries the clock and takes no data delay.
set input_ports [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -max $input_max -clock clk $input_ports
set_input_delay -min $input_min -clock clk $input_ports
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The macros' address, data and mask pins allow 0.6 ns of slew. The same limit and a fan-out
# limit of 16 hold for every net, so that synthesis and layout buffer wide nets alike.
set_max_transition 0.6 [current_design]
set_max_fanout 16 [current_design]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.02 [all_outputs]
