+incdir+dv/model
+incdir+dv/top
-f rtl/pho_trig.f
-f rtl/macros/pho_macros.f
-f dv/checkers.f
dv/top/tb_top.sv
