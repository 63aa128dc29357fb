[tasks]
prove
cover
cover_wd12

[options]
prove: mode prove
prove: depth 47
cover: mode cover
cover: depth 30
cover_wd12: mode cover
cover_wd12: depth 64

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
cover_wd12: smtbmc yices

[script]
prove: read_slang -I include avp_clock_gate_fv.v avp_axis_buf.v avp_crc32_64.v avp_lane_rx.v avp_link_rx.v avp_rx_regnum.v avp_link_rx_front.v avp_rx_progress_fv.sv --top avp_rx_progress_fv -G BOUND=45
cover: read_slang -I include avp_clock_gate_fv.v avp_axis_buf.v avp_crc32_64.v avp_lane_rx.v avp_link_rx.v avp_rx_regnum.v avp_link_rx_front.v avp_rx_progress_fv.sv --top avp_rx_progress_fv -G BOUND=17 -G STRENGTHEN=0
cover_wd12: read_slang -I include avp_clock_gate_fv.v avp_axis_buf.v avp_crc32_64.v avp_lane_rx.v avp_link_rx.v avp_rx_regnum.v avp_link_rx_front.v avp_rx_progress_fv.sv --top avp_rx_progress_fv -G BOUND=49 -G WATCHDOG=12 -G STRENGTHEN=0 -G GUIDE=1
cutpoint w:*crc_match
prep -top avp_rx_progress_fv

[files]
include ../../rtl/include
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_axis_buf.v ../../rtl/avp_axis_buf.v
avp_crc32_64.v ../../rtl/avp_crc32_64.v
avp_lane_rx.v ../../rtl/avp_lane_rx.v
avp_link_rx.v ../../rtl/avp_link_rx.v
avp_rx_regnum.v ../../rtl/avp_rx_regnum.v
avp_link_rx_front.v ../../rtl/avp_link_rx_front.v
avp_rx_progress_fv.sv avp_rx_progress_fv.sv
