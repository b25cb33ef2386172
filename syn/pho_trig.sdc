# 575 MHz, in the cells' unit (ps)
set clock_period 1739
set io_delay_max [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [get_ports {phy_rx_* xtrig_in psel penable pwrite paddr pwdata pstrb pprot m_axi_*ready m_axi_bvalid m_axi_bid m_axi_bresp}]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $io_delay_max $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_delay_max $data_outputs
set_output_delay -clock clk -min 0 $data_outputs

# the reset tree is not buffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst_n]
