rtl/pho_ram_1r1w.sv
rtl/pho_ram_1p.sv
-f rtl/macros/pho_macros.f
dv/ram/tb_ram_1r1w_check.sv
dv/ram/tb_ram_1p_check.sv
dv/ram/tb_ram.sv
