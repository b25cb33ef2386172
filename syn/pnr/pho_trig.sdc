# 575 MHz, in the cells' unit (ps), as in the top's constraints, on every part of the 4-lane build
set clock_period 1739
set io_delay_max [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# In the block every input is launched, and every output captured, by a flop of a neighbouring part
# on the same clock tree, so the port delays are taken from the clock at one of this part's own
# flops. Before the tree is built the clock is ideal and the reference adds nothing.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]

set_input_delay -clock clk -reference_pin $reference_pin -max $io_delay_max $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin -min 0 $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $io_delay_max $data_outputs
set_output_delay -clock clk -reference_pin $reference_pin -min 0 $data_outputs

# Every data input is driven in the top by a register of a neighbouring part, so the port takes the
# drive and clock-to-output delay of the library's flop instead of an ideal edge.
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN $data_inputs

# The reset synchronizer's rst_n is asynchronous and clears only its two flops, so the port is
# cut there. Every other part takes the synchronized reset on rst_n, which is released in step
# with clk and stays timed for recovery and removal as an input.
if {[llength [get_ports -quiet rst_sync_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
