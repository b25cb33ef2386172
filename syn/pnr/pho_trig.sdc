# 575 MHz, in the cells' unit (ps), as in the top's constraints, on every part of the 4-lane build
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

# The reset synchronizer's rst_n is asynchronous and clears only its two flops, so the port is
# cut there. Every other part takes the synchronized reset on rst_n, which is released in step
# with clk and stays timed for recovery and removal as an input.
if {[llength [get_ports -quiet rst_sync_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
