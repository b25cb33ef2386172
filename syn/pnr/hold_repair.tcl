# hold at the fast corner, once more after the clock tree
# Inputs are held for 0 ps after the edge at the port, while the flops that sample them are clocked
# later through the tree, so every input path needs hold buffers. The step's own repair stops at the
# default cap of 20 % new buffers, and this pass lifts the cap.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
