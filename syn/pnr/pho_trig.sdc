# 575 MHz, in the cells' unit (ps), as in the top's constraints
set clock_period 1739
set io_delay_max [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $io_delay_max $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_delay_max $data_outputs
set_output_delay -clock clk -min 0 $data_outputs

# rst_n is asynchronous and clears only the two flops of the reset synchronizer
set_false_path -from [get_ports rst_n]
