# 575 MHz, in the cells' unit (ps)
set clock_period 1739
set io_delay_max [expr {0.2 * $clock_period}]

# clock to output of a loaded flop at the slow corner (127 ps on the most loaded flop of the
# unit's own worst path), rounded up
set register_launch 130

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# In the top every data input of this unit comes straight from a flop: the group settings and
# realign pulses from the register file, the words and down flags from the lane ingress stage-0
# register, and the error vectors from the stage-1 register of each lane's PRBS checker. The
# unit alone therefore gets the launch of a flop on them, not the budget of a port of the chip.
set data_inputs [get_ports {regs_* ingress_* prbs_*}]
set_input_delay -clock clk -max $register_launch $data_inputs
set_input_delay -clock clk -min 0 $data_inputs

set data_outputs [all_outputs]
set_output_delay -clock clk -max $io_delay_max $data_outputs
set_output_delay -clock clk -min 0 $data_outputs

# rst_n comes from the reset synchronizer of the top, whose recovery is timed in the whole
# build, so the port is cut here as the top's constraints cut theirs.
set_false_path -from [get_ports rst_n]
