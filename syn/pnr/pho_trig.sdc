# 575 MHz, in the cells' unit (ps), as in the top's constraints, on every part of the 4-lane build
set clock_period 1739
set io_delay_max [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The block's own ports that this part takes straight from the top's pins, by the part's port names
# (PNR_BLOCK_PORTS of config.mk, checked against the top's RTL before each layout).
if {![info exists ::env(PNR_BLOCK_PORTS)]} {
  error "pho_trig.sdc: PNR_BLOCK_PORTS is not set; syn/pnr/config.mk gives it for each part"
}
set block_port_names {}
foreach name $::env(PNR_BLOCK_PORTS) {
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} {
    error "pho_trig.sdc: PNR_BLOCK_PORTS names $name, which is no port of $::env(DESIGN_NAME)"
  }
  foreach port $ports {
    lappend block_port_names [get_full_name $port]
  }
}
set block_inputs {}
set part_inputs {}
foreach port $data_inputs {
  if {[lsearch -exact $block_port_names [get_full_name $port]] >= 0} {
    lappend block_inputs $port
  } else {
    lappend part_inputs $port
  }
}
set block_outputs {}
set part_outputs {}
foreach port $data_outputs {
  if {[lsearch -exact $block_port_names [get_full_name $port]] >= 0} {
    lappend block_outputs $port
  } else {
    lappend part_outputs $port
  }
}

# Ports between parts: in the block every such input is launched, and every such output captured,
# by a flop of a neighbouring part on the same clock tree, so their delays are taken from the clock
# at one of this part's own flops. Before the tree is built the clock is ideal and the reference
# adds nothing.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]

if {[llength $part_inputs] > 0} {
  set_input_delay -clock clk -reference_pin $reference_pin -max $io_delay_max $part_inputs
  set_input_delay -clock clk -reference_pin $reference_pin -min 0 $part_inputs
}
if {[llength $part_outputs] > 0} {
  set_output_delay -clock clk -reference_pin $reference_pin -max $io_delay_max $part_outputs
  set_output_delay -clock clk -reference_pin $reference_pin -min 0 $part_outputs
}

# Exception to the reference pin: the block's own ports. The specification gives them 0 to 348 ps
# from the rising edge at the block's clk pin, which is this part's clk port, so their delays are
# taken from that port and the part's clock insertion delay counts against their hold and outputs.
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -max $io_delay_max $block_inputs
  set_input_delay -clock clk -min 0 $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max $io_delay_max $block_outputs
  set_output_delay -clock clk -min 0 $block_outputs
}

# Every data input is driven in the top by a register of a neighbouring part, so the port takes the
# drive and clock-to-output delay of the library's flop instead of an ideal edge.
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN $data_inputs

# The reset synchronizer's rst_n is the block's own reset, which is asynchronous and clears only
# its two flops, so the port is cut there and the delays given to it above as a block port do not
# apply. Every other part takes the synchronized reset on rst_n, which is released in step
# with clk and stays timed for recovery and removal as an input.
if {[llength [get_ports -quiet rst_sync_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
