+incdir+dv/model
rtl/pho_pkg.sv
rtl/pho_seq_cfg.sv
rtl/pho_seq_cond.sv
rtl/pho_seq_entry.sv
rtl/pho_seq_compose.sv
rtl/pho_seq_distance.sv
rtl/pho_seq_reduce.sv
rtl/pho_seq_shift.sv
rtl/pho_seq_next.sv
rtl/pho_seq_loop.sv
rtl/pho_seq_top.sv
rtl/checkers/pho_seq_checker.sv
dv/seq/tb_seq.sv
