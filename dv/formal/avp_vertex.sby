[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 50

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I include avp_clock_gate_fv.v avp_hist_bank.v avp_vertex_argmax.v avp_vertex.v avp_vertex_fv.sv --top avp_vertex_fv
prep -top avp_vertex_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_sched.vh ../../rtl/include/avp_sched.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_hist_bank.v ../../rtl/avp_hist_bank.v
avp_vertex_argmax.v ../../rtl/avp_vertex_argmax.v
avp_vertex.v ../../rtl/avp_vertex.v
avp_vertex_fv.sv avp_vertex_fv.sv
