dv/checkers/avp_accum_log_chk.sv
dv/checkers/avp_alpha_dly_chk.sv
dv/checkers/avp_axis_buf_chk.sv
dv/checkers/avp_bcast_beat_chk.sv
dv/checkers/avp_bcast_chk.sv
dv/checkers/avp_bcast_map_chk.sv
dv/checkers/avp_chg_fifo_chk.sv
dv/checkers/avp_classify_chk.sv
dv/checkers/avp_config_chk.sv
dv/checkers/avp_config_rec_chk.sv
dv/checkers/avp_config_regs_chk.sv
dv/checkers/avp_event_store_chk.sv
dv/checkers/avp_hist_bank_chk.sv
dv/checkers/avp_lane_rx_chk.sv
dv/checkers/avp_link_rx_chk.sv
dv/checkers/avp_median_calc_chk.sv
dv/checkers/avp_median_chk.sv
dv/checkers/avp_median_sort_chk.sv
dv/checkers/avp_monitor_chk.sv
dv/checkers/avp_out_fifo_chk.sv
dv/checkers/avp_pack_chk.sv
dv/checkers/avp_pair_array_chk.sv
dv/checkers/avp_power_chk.sv
dv/checkers/avp_pu_estimator_chk.sv
dv/checkers/avp_pu_sumset_chk.sv
dv/checkers/avp_pu_fold_chk.sv
dv/checkers/avp_pu_sample_chk.sv
dv/checkers/avp_ram_1r1w_chk.sv
dv/checkers/avp_ram_1rw_chk.sv
dv/checkers/avp_rx_regnum_chk.sv
dv/checkers/avp_seq_chk.sv
dv/checkers/avp_sort_array_chk.sv
dv/checkers/avp_sort_chk.sv
dv/checkers/avp_top_chk.sv
dv/checkers/avp_vertex_chk.sv
dv/checkers/avp_weight_chk.sv
