+incdir+dv/model
rtl/pho_pkg.sv
dv/deskew/tb_deskew_model.sv
