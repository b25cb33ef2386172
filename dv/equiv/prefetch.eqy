[gold]
read_slang gold/rtl/pho_pkg.sv gold/rtl/pho_axi_dma_prefetch.sv gold/dv/equiv/prefetch_masked.sv --top pho_prefetch_masked

[gate]
read_slang gate/rtl/pho_pkg.sv gate/rtl/pho_axi_dma_prefetch.sv gold/dv/equiv/prefetch_masked.sv --top pho_prefetch_masked

[script]
hierarchy -top pho_prefetch_masked
proc
flatten
# the entry slots become registers
memory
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
