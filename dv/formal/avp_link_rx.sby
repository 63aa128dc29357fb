[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I include avp_clock_gate_fv.v avp_axis_buf.v avp_crc32_64.v avp_lane_rx.v avp_link_rx.v avp_rx_regnum.v avp_link_rx_front.v avp_link_rx_fv.sv --top avp_link_rx_fv
prep -top avp_link_rx_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_word.vh ../../rtl/include/avp_word.vh
include/avp_frame.vh ../../rtl/include/avp_frame.vh
include/avp_sched.vh ../../rtl/include/avp_sched.vh
include/avp_rec.vh ../../rtl/include/avp_rec.vh
include/avp_regs.vh ../../rtl/include/avp_regs.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_axis_buf.v ../../rtl/avp_axis_buf.v
avp_crc32_64.v ../../rtl/avp_crc32_64.v
avp_lane_rx.v ../../rtl/avp_lane_rx.v
avp_link_rx.v ../../rtl/avp_link_rx.v
avp_rx_regnum.v ../../rtl/avp_rx_regnum.v
avp_link_rx_front.v ../../rtl/avp_link_rx_front.v
avp_link_rx_fv.sv avp_link_rx_fv.sv
