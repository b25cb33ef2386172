+incdir+dv/model
+incdir+dv/deskew
rtl/pho_pkg.sv
rtl/pho_lane_ingress.sv
rtl/pho_deskew_cfg.sv
rtl/pho_deskew_marker_search.sv
rtl/pho_deskew_lane_ctrl.sv
rtl/pho_deskew_fifo.sv
rtl/pho_deskew_shift.sv
rtl/pho_deskew_window.sv
rtl/pho_deskew_rank.sv
rtl/pho_deskew_group_ctrl.sv
rtl/pho_deskew_top.sv
rtl/checkers/pho_deskew_checker.sv
rtl/checkers/pho_deskew_fifo_checker.sv
dv/deskew/tb_deskew.sv
dv/deskew/tb_deskew_lanes4.sv
