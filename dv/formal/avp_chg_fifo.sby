[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I include avp_clock_gate_fv.v avp_chg_fifo.v avp_chg_fifo_fv.sv --top avp_chg_fifo_fv
prep -top avp_chg_fifo_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_word.vh ../../rtl/include/avp_word.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_chg_fifo.v ../../rtl/avp_chg_fifo.v
avp_chg_fifo_fv.sv avp_chg_fifo_fv.sv
