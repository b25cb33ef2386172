[gold]
read_slang gold/rtl/pho_pkg.sv gold/rtl/pho_seq_cfg.sv gold/rtl/pho_seq_cond.sv gold/rtl/pho_seq_entry.sv gold/rtl/pho_seq_compose.sv gold/rtl/pho_seq_distance.sv gold/rtl/pho_seq_reduce.sv gold/rtl/pho_seq_shift.sv gold/rtl/pho_seq_next.sv gold/rtl/pho_seq_loop.sv gold/rtl/pho_seq_top.sv --top pho_seq_top

[gate]
read_slang gate/rtl/pho_pkg.sv gate/rtl/pho_seq_cfg.sv gate/rtl/pho_seq_cond.sv gate/rtl/pho_seq_entry.sv gate/rtl/pho_seq_compose.sv gate/rtl/pho_seq_distance.sv gate/rtl/pho_seq_reduce.sv gate/rtl/pho_seq_shift.sv gate/rtl/pho_seq_next.sv gate/rtl/pho_seq_loop.sv gate/rtl/pho_seq_top.sv --top pho_seq_top

[script]
hierarchy -top pho_seq_top
proc
flatten
opt_dff -nodffe -nosdff
async2sync
# start from the state left by one reset cycle, so that reset values take part in the proof
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
rename -hide w:* i:* o:* %u %d

[partition *]
merge *

[strategy bmc]
use sby
engine smtbmc yices
depth 14
xprop off
