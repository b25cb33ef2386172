[options]
mode prove

[engines]
abc pdr

[script]
read_slang pho_pkg.sv pho_capture_buffer.sv capture_write_check.sv --top pho_capture_write_check
hierarchy -top pho_capture_write_check
proc
flatten
async2sync
# start from the state left by one reset cycle
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[files]
rtl/pho_pkg.sv
rtl/pho_capture_buffer.sv
dv/equiv/capture_write_check.sv
