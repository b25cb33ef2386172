+incdir+dv/dict_insert
rtl/pho_pkg.sv
rtl/pho_ram_1p.sv
-f rtl/macros/pho_macros.f
rtl/pho_dict_hash.sv
rtl/pho_dict_insert_tables.sv
rtl/pho_dict_insert_path.sv
rtl/pho_dict_insert.sv
rtl/checkers/pho_dict_insert_checker.sv
dv/dict_insert/tb_dict_insert.sv
