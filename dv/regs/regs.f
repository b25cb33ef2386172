rtl/pho_pkg.sv
rtl/pho_regs_pkg.sv
rtl/pho_regs_apb.sv
rtl/pho_regs_global.sv
rtl/pho_regs_config.sv
rtl/pho_regs_match.sv
rtl/pho_regs_dict.sv
rtl/pho_regs_capture.sv
rtl/pho_regs_prbs.sv
rtl/pho_regs_level.sv
rtl/pho_regs_io.sv
rtl/pho_regs_xlink.sv
rtl/pho_regs.sv
rtl/checkers/pho_regs_checker.sv
dv/regs/tb_regs.sv
dv/regs/tb_regs_trig_only.sv
