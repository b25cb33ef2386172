// bound checker modules, for simulation and lint only
rtl/checkers/pho_deskew_checker.sv
rtl/checkers/pho_deskew_fifo_checker.sv
rtl/checkers/pho_lane_match_checker.sv
rtl/checkers/pho_merge_checker.sv
rtl/checkers/pho_event_merge_counter_checker.sv
rtl/checkers/pho_regs_checker.sv
rtl/checkers/pho_seq_checker.sv
rtl/checkers/pho_trig_io_checker.sv
rtl/checkers/pho_capture_checker.sv
rtl/checkers/pho_axi_checker.sv
rtl/checkers/pho_dict_insert_checker.sv
rtl/checkers/pho_dict_checker.sv
rtl/checkers/pho_group_match_checker.sv
rtl/checkers/pho_prbs_checker_checker.sv
rtl/checkers/pho_xlink_checker.sv
