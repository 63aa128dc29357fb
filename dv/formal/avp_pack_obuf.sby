[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 70

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I include avp_clock_gate_fv.v avp_ram_1r1w.v avp_axis_buf.v avp_out_fifo.v avp_pack.v avp_pack_obuf_fv.sv --top avp_pack_obuf_fv
cutpoint w:*u_obuf.rdata
prep -top avp_pack_obuf_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_word.vh ../../rtl/include/avp_word.vh
include/avp_frame.vh ../../rtl/include/avp_frame.vh
include/avp_rec.vh ../../rtl/include/avp_rec.vh
include/avp_regs.vh ../../rtl/include/avp_regs.vh
include/avp_sched.vh ../../rtl/include/avp_sched.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_ram_1r1w.v ../../rtl/avp_ram_1r1w.v
avp_axis_buf.v ../../rtl/avp_axis_buf.v
avp_out_fifo.v ../../rtl/avp_out_fifo.v
avp_pack.v ../../rtl/avp_pack.v
avp_pack_obuf_fv.sv avp_pack_obuf_fv.sv
