rtl/pho_pkg.sv
rtl/pho_lane_match.sv
rtl/pho_lane_match_array.sv
rtl/checkers/pho_lane_match_checker.sv
dv/match/tb_match.sv
dv/match/tb_match_lanes4.sv
