[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 95

[engines]
smtbmc yices

[script]
prove: read_slang -I include avp_clock_gate_fv.v avp_recip_rom.v avp_median_sort.v avp_median_calc.v avp_pu_sumset.v avp_median.v avp_median_fv.sv --top avp_median_fv
cover: read_slang -I include avp_clock_gate_fv.v avp_recip_rom.v avp_median_sort.v avp_median_calc.v avp_pu_sumset.v avp_median.v avp_median_fv.sv --top avp_median_fv -G COVER=1
prep -top avp_median_fv

[files]
include/avp_params.vh ../../rtl/include/avp_params.vh
include/avp_num.vh ../../rtl/include/avp_num.vh
include/avp_rec.vh ../../rtl/include/avp_rec.vh
include/avp_regs.vh ../../rtl/include/avp_regs.vh
include/avp_sched.vh ../../rtl/include/avp_sched.vh
avp_clock_gate_fv.v avp_clock_gate_fv.v
avp_recip_rom.v ../../rtl/avp_recip_rom.v
avp_median_sort.v ../../rtl/avp_median_sort.v
avp_median_calc.v ../../rtl/avp_median_calc.v
avp_pu_sumset.v ../../rtl/avp_pu_sumset.v
avp_median.v ../../rtl/avp_median.v
avp_median_fv.sv avp_median_fv.sv
