[tasks]
prove

[options]
prove: mode prove
prove: depth 50

[engines]
prove: smtbmc yices

[script]
read_slang -I include avp_seq.v avp_seq_fv.sv --top avp_seq_fv
prep -top avp_seq_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_sched.vh ../../rtl/include/avp_sched.vh
include/avp_rec.vh ../../rtl/include/avp_rec.vh
avp_seq.v ../../rtl/avp_seq.v
avp_seq_fv.sv avp_seq_fv.sv
