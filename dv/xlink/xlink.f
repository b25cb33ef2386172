+incdir+dv/model
rtl/pho_pkg.sv
rtl/pho_xlink_ring.sv
rtl/pho_xlink.sv
rtl/checkers/pho_xlink_checker.sv
dv/xlink/tb_xlink.sv
