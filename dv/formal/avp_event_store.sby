[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I include avp_clock_gate_fv.v avp_event_store.v avp_event_store_fv.sv --top avp_event_store_fv
prep -top avp_event_store_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_word.vh ../../rtl/include/avp_word.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_event_store.v ../../rtl/avp_event_store.v
avp_event_store_fv.sv avp_event_store_fv.sv
