rtl/pho_pkg.sv
rtl/pho_destripe.sv
rtl/pho_group_match.sv
rtl/pho_group_match_top.sv
rtl/checkers/pho_group_match_checker.sv
dv/group/tb_group.sv
dv/group/tb_group_lanes4.sv
