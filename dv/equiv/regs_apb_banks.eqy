[gold]
read_slang gold/rtl/pho_pkg.sv gold/rtl/pho_regs_pkg.sv gold/rtl/pho_regs_apb.sv gold/dv/equiv/regs_apb_banks.sv --top pho_regs_apb_banks

[gate]
read_slang gate/rtl/pho_pkg.sv gate/rtl/pho_regs_pkg.sv gate/rtl/pho_regs_apb.sv gold/dv/equiv/regs_apb_banks.sv --top pho_regs_apb_banks

[script]
hierarchy -top pho_regs_apb_banks
proc
flatten
opt_dff -nodffe -nosdff
async2sync
# start from the state left by one reset cycle, so that reset values take part in the proof
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
rename -hide w:* i:* o:* %u %d

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
