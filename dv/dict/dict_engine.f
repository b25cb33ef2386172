rtl/pho_pkg.sv
rtl/pho_ram_1r1w.sv
rtl/pho_ram_1p.sv
-f rtl/macros/pho_macros.f
rtl/pho_dict_hash.sv
rtl/pho_dict_insert_tables.sv
rtl/pho_dict_insert_path.sv
rtl/pho_dict_insert.sv
rtl/checkers/pho_dict_insert_checker.sv
rtl/pho_dict_lookup_table.sv
rtl/pho_dict_lookup_port.sv
rtl/pho_dict_top.sv
rtl/checkers/pho_dict_checker.sv
dv/dict/tb_dict.sv
