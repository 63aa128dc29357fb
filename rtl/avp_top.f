+incdir+rtl/include
rtl/avp_reset_sync.v
rtl/avp_clock_gate.v
rtl/avp_axis_buf.v
rtl/avp_ram_1r1w.v
rtl/avp_ram_1rw.v
rtl/avp_config.v
rtl/avp_config_regs.v
rtl/avp_config_rec.v
rtl/avp_link_rx_front.v
rtl/avp_link_rx.v
rtl/avp_rx_regnum.v
rtl/avp_lane_rx.v
rtl/avp_crc32_64.v
rtl/avp_seq.v
rtl/avp_vertex.v
rtl/avp_hist_bank.v
rtl/avp_vertex_argmax.v
rtl/avp_event_store.v
rtl/avp_classify.v
rtl/avp_bcast.v
rtl/avp_bcast_beat.v
rtl/avp_bcast_bins.v
rtl/avp_bcast_map.v
rtl/avp_bcast_nbr.v
rtl/avp_bcast_place.v
rtl/avp_bcast_slot.v
rtl/avp_power.v
rtl/avp_pair_array.v
rtl/avp_pair_row.v
rtl/avp_pair_engine.v
rtl/avp_recip_rom.v
rtl/avp_accum_log.v
rtl/avp_log_rom.v
rtl/avp_ptab_rom.v
rtl/avp_alpha_dly.v
rtl/avp_pu_sample.v
rtl/avp_weight.v
rtl/avp_weight_cdf.v
rtl/avp_pu_sumset.v
rtl/avp_pu_estimator.v
rtl/avp_pu_fold.v
rtl/avp_median_sort.v
rtl/avp_median_calc.v
rtl/avp_median.v
rtl/avp_count_rom.v
rtl/avp_sort.v
rtl/avp_sort_array.v
rtl/avp_chg_fifo.v
rtl/avp_pack.v
rtl/avp_out_fifo.v
rtl/avp_monitor.v
rtl/avp_top.v
