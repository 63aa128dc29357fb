[tasks]
prove small
full large
cover small
cover_full large

[options]
prove: mode prove
prove: depth 4
full: mode prove
full: depth 4
cover: mode cover
cover: depth 30
cover_full: mode cover
cover_full: depth 90

[engines]
prove: smtbmc yices
full: smtbmc yices
cover: smtbmc yices
cover_full: smtbmc bitwuzla

[script]
small: read_slang -I include avp_clock_gate_fv.v avp_alpha_dly.v avp_alpha_dly_fv.sv --top avp_alpha_dly_fv
large: read_slang -I include avp_clock_gate_fv.v avp_alpha_dly.v avp_alpha_dly_fv.sv --top avp_alpha_dly_fv -G FULL=1
prep -top avp_alpha_dly_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_word.vh ../../rtl/include/avp_word.vh
include/avp_num.vh ../../rtl/include/avp_num.vh
include/avp_sched.vh ../../rtl/include/avp_sched.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_alpha_dly.v ../../rtl/avp_alpha_dly.v
avp_alpha_dly_fv.sv avp_alpha_dly_fv.sv
