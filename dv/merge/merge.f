rtl/pho_pkg.sv
rtl/pho_event_merge_counter.sv
rtl/pho_event_merge_counters.sv
rtl/pho_event_merge.sv
rtl/pho_trig_io.sv
rtl/checkers/pho_merge_checker.sv
rtl/checkers/pho_trig_io_checker.sv
dv/merge/tb_merge.sv
dv/merge/tb_merge_lanes4.sv
