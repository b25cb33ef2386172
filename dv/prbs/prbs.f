rtl/pho_pkg.sv
rtl/pho_prbs_counters.sv
rtl/pho_prbs_checker.sv
rtl/checkers/pho_prbs_checker_checker.sv
dv/prbs/tb_prbs.sv
dv/prbs/tb_prbs_narrow.sv
