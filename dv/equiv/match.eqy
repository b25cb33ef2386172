[gold]
read_slang gold/rtl/pho_pkg.sv gold/rtl/pho_lane_match.sv gold/dv/equiv/match_paired.sv --top pho_lane_match_paired

[gate]
read_slang gate/rtl/pho_pkg.sv gate/rtl/pho_lane_match.sv gold/dv/equiv/match_paired.sv --top pho_lane_match_paired

[script]
hierarchy -top pho_lane_match_paired
proc
flatten
opt_dff -nodffe -nosdff
async2sync
# start from the state left by one reset cycle, so that reset values take part in the proof
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
rename -hide w:* i:* o:* %u %d

[strategy pdr]
use sby
engine abc pdr
xprop off
