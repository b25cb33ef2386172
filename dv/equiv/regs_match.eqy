[gold]
read_slang gold/rtl/pho_pkg.sv gold/rtl/pho_regs_pkg.sv gold/rtl/pho_regs_apb.sv gold/rtl/pho_regs_global.sv gold/rtl/pho_regs_config.sv gold/rtl/pho_regs_match.sv gold/rtl/pho_regs_level.sv gold/rtl/pho_regs_io.sv gold/rtl/pho_regs_prbs.sv gold/rtl/pho_regs_dict.sv gold/rtl/pho_regs_capture.sv gold/rtl/pho_regs_xlink.sv gold/rtl/pho_regs.sv --top pho_regs

[gate]
read_slang gate/rtl/pho_pkg.sv gate/rtl/pho_regs_pkg.sv gate/rtl/pho_regs_apb.sv gate/rtl/pho_regs_global.sv gate/rtl/pho_regs_config.sv gate/rtl/pho_regs_match.sv gate/rtl/pho_regs_level.sv gate/rtl/pho_regs_io.sv gate/rtl/pho_regs_prbs.sv gate/rtl/pho_regs_dict.sv gate/rtl/pho_regs_capture.sv gate/rtl/pho_regs_xlink.sv gate/rtl/pho_regs.sv --top pho_regs

[script]
hierarchy -top pho_regs
proc
flatten
opt_dff -nodffe -nosdff
async2sync
# start from the state left by one reset cycle, so that reset values take part in the proof
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The decoded bank select and the bank read words may differ between the copies in the fields
# that the selected bank does not use, so they are not matched and stay inside the partitions.
# Every other register is matched by name and cuts the design into partitions.
[match pho_regs]
gold-nomatch *decode_select*
gate-nomatch *decode_select*
gold-nomatch *bank_write*
gate-nomatch *bank_write*
gold-nomatch *read_index*
gate-nomatch *read_index*
gold-nomatch *read_word*
gate-nomatch *read_word*

[strategy induction]
use sby
engine smtbmc yices
depth 4
xprop off
