+incdir+dv/model
+incdir+dv/top
+incdir+dv/xlink2
-f rtl/pho_trig.f
-f rtl/macros/pho_macros.f
-f dv/checkers.f
dv/xlink2/tb_xlink2.sv
