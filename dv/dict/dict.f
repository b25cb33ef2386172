rtl/pho_pkg.sv
rtl/pho_ram_1r1w.sv
-f rtl/macros/pho_macros.f
rtl/pho_dict_hash.sv
rtl/pho_dict_lookup_table.sv
rtl/pho_dict_lookup_port.sv
rtl/pho_dict_top.sv
rtl/checkers/pho_dict_checker.sv
dv/dict/tb_dict_writer.sv
dv/dict/tb_dict.sv
