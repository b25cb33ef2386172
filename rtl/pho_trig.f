rtl/pho_pkg.sv
rtl/pho_regs_pkg.sv
rtl/pho_sync_reset.sv
rtl/pho_ram_1r1w.sv
rtl/pho_ram_1p.sv
rtl/pho_lane_ingress.sv
rtl/pho_prbs_counters.sv
rtl/pho_prbs_checker.sv
rtl/pho_deskew_cfg.sv
rtl/pho_deskew_fifo.sv
rtl/pho_deskew_group_ctrl.sv
rtl/pho_deskew_lane_ctrl.sv
rtl/pho_deskew_marker_search.sv
rtl/pho_deskew_rank.sv
rtl/pho_deskew_shift.sv
rtl/pho_deskew_window.sv
rtl/pho_deskew_top.sv
rtl/pho_lane_match_array.sv
rtl/pho_lane_match.sv
rtl/pho_destripe.sv
rtl/pho_group_match.sv
rtl/pho_group_match_top.sv
rtl/pho_dict_hash.sv
rtl/pho_dict_lookup_table.sv
rtl/pho_dict_lookup_port.sv
rtl/pho_dict_insert_tables.sv
rtl/pho_dict_insert_path.sv
rtl/pho_dict_insert.sv
rtl/pho_dict_top.sv
rtl/pho_event_merge.sv
rtl/pho_event_merge_counter.sv
rtl/pho_event_merge_counters.sv
rtl/pho_seq_cfg.sv
rtl/pho_seq_compose.sv
rtl/pho_seq_cond.sv
rtl/pho_seq_entry.sv
rtl/pho_seq_loop.sv
rtl/pho_seq_next.sv
rtl/pho_seq_distance.sv
rtl/pho_seq_reduce.sv
rtl/pho_seq_shift.sv
rtl/pho_seq_top.sv
rtl/pho_trig_io.sv
rtl/pho_xlink_ring.sv
rtl/pho_xlink.sv
rtl/pho_regs.sv
rtl/pho_regs_apb.sv
rtl/pho_regs_config.sv
rtl/pho_regs_global.sv
rtl/pho_regs_io.sv
rtl/pho_regs_level.sv
rtl/pho_regs_match.sv
rtl/pho_regs_dict.sv
rtl/pho_regs_capture.sv
rtl/pho_regs_prbs.sv
rtl/pho_regs_xlink.sv
rtl/pho_capture_buffer.sv
rtl/pho_axi_dma_prefetch.sv
rtl/pho_axi_dma.sv
rtl/pho_capture_top.sv
rtl/pho_trig_top.sv
