[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 205
cover: skip 191

[engines]
smtbmc yices

[script]
prove: read_slang -I rtl/include --blackboxed-module avp_config --blackboxed-module avp_vertex --blackboxed-module avp_event_store --blackboxed-module avp_classify --blackboxed-module avp_bcast --blackboxed-module avp_power --blackboxed-module avp_pair_array --blackboxed-module avp_accum_log --blackboxed-module avp_alpha_dly --blackboxed-module avp_pu_sample --blackboxed-module avp_median --blackboxed-module avp_weight --blackboxed-module avp_pu_estimator --blackboxed-module avp_sort --blackboxed-module avp_monitor --blackboxed-module avp_crc32_64 --blackboxed-module avp_ram_1r1w avp_clock_gate_fv.v rtl/avp_reset_sync.v rtl/avp_axis_buf.v rtl/avp_ram_1r1w.v rtl/avp_ram_1rw.v rtl/avp_config.v rtl/avp_config_regs.v rtl/avp_config_rec.v rtl/avp_link_rx_front.v rtl/avp_link_rx.v rtl/avp_rx_regnum.v rtl/avp_lane_rx.v rtl/avp_crc32_64.v rtl/avp_seq.v rtl/avp_vertex.v rtl/avp_hist_bank.v rtl/avp_vertex_argmax.v rtl/avp_event_store.v rtl/avp_classify.v rtl/avp_bcast.v rtl/avp_bcast_beat.v rtl/avp_bcast_bins.v rtl/avp_bcast_map.v rtl/avp_bcast_nbr.v rtl/avp_bcast_place.v rtl/avp_bcast_slot.v rtl/avp_power.v rtl/avp_pair_array.v rtl/avp_pair_row.v rtl/avp_pair_engine.v rtl/avp_recip_rom.v rtl/avp_accum_log.v rtl/avp_log_rom.v rtl/avp_ptab_rom.v rtl/avp_alpha_dly.v rtl/avp_pu_sample.v rtl/avp_weight.v rtl/avp_weight_cdf.v rtl/avp_pu_sumset.v rtl/avp_pu_estimator.v rtl/avp_pu_fold.v rtl/avp_median_sort.v rtl/avp_median_calc.v rtl/avp_median.v rtl/avp_count_rom.v rtl/avp_sort.v rtl/avp_sort_array.v rtl/avp_chg_fifo.v rtl/avp_pack.v rtl/avp_out_fifo.v rtl/avp_monitor.v rtl/avp_top.v avp_latency_fv.sv --top avp_latency_fv
cover: read_slang -I rtl/include --blackboxed-module avp_config --blackboxed-module avp_vertex --blackboxed-module avp_event_store --blackboxed-module avp_classify --blackboxed-module avp_bcast --blackboxed-module avp_power --blackboxed-module avp_pair_array --blackboxed-module avp_accum_log --blackboxed-module avp_alpha_dly --blackboxed-module avp_pu_sample --blackboxed-module avp_median --blackboxed-module avp_weight --blackboxed-module avp_pu_estimator --blackboxed-module avp_sort --blackboxed-module avp_monitor --blackboxed-module avp_crc32_64 --blackboxed-module avp_ram_1r1w avp_clock_gate_fv.v rtl/avp_reset_sync.v rtl/avp_axis_buf.v rtl/avp_ram_1r1w.v rtl/avp_ram_1rw.v rtl/avp_config.v rtl/avp_config_regs.v rtl/avp_config_rec.v rtl/avp_link_rx_front.v rtl/avp_link_rx.v rtl/avp_rx_regnum.v rtl/avp_lane_rx.v rtl/avp_crc32_64.v rtl/avp_seq.v rtl/avp_vertex.v rtl/avp_hist_bank.v rtl/avp_vertex_argmax.v rtl/avp_event_store.v rtl/avp_classify.v rtl/avp_bcast.v rtl/avp_bcast_beat.v rtl/avp_bcast_bins.v rtl/avp_bcast_map.v rtl/avp_bcast_nbr.v rtl/avp_bcast_place.v rtl/avp_bcast_slot.v rtl/avp_power.v rtl/avp_pair_array.v rtl/avp_pair_row.v rtl/avp_pair_engine.v rtl/avp_recip_rom.v rtl/avp_accum_log.v rtl/avp_log_rom.v rtl/avp_ptab_rom.v rtl/avp_alpha_dly.v rtl/avp_pu_sample.v rtl/avp_weight.v rtl/avp_weight_cdf.v rtl/avp_pu_sumset.v rtl/avp_pu_estimator.v rtl/avp_pu_fold.v rtl/avp_median_sort.v rtl/avp_median_calc.v rtl/avp_median.v rtl/avp_count_rom.v rtl/avp_sort.v rtl/avp_sort_array.v rtl/avp_chg_fifo.v rtl/avp_pack.v rtl/avp_out_fifo.v rtl/avp_monitor.v rtl/avp_top.v avp_latency_fv.sv --top avp_latency_fv -G COVER=1
cutpoint -blackbox
prep -top avp_latency_fv

[files]
rtl ../../rtl
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_latency_fv.sv avp_latency_fv.sv
