# 575 MHz, in the cells' unit (ps)
set clock_period 1739
set io_delay_max [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# the sequencer sits between registered units on both sides
set_input_delay -clock clk -max $io_delay_max [get_ports {regs_* merge_*}]
set_input_delay -clock clk -min 0 [get_ports {regs_* merge_*}]
set_output_delay -clock clk -max $io_delay_max [get_ports {seq_*}]
set_output_delay -clock clk -min 0 [get_ports {seq_*}]

# the reset tree is not buffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst_n]
