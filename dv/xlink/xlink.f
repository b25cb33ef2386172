+incdir+dv/model
rtl/pho_pkg.sv
rtl/pho_xlink_ring.sv
rtl/pho_xlink.sv
dv/xlink/tb_xlink.sv
