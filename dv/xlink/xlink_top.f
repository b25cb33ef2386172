+incdir+dv/model
-f rtl/pho_trig.f
-f rtl/macros/pho_macros.f
-f dv/checkers.f
dv/xlink/tb_xlink_top.sv
