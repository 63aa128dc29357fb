[gold]
read_verilog -sv -lib -I gold/rtl/include gold/rtl/avp_clock_gate.v
read_verilog -sv -lib -I gold/rtl/include gold/rtl/avp_bcast_bins.v
read_verilog -sv -I gold/rtl/include gold/rtl/avp_bcast_beat.v
prep -top avp_bcast_beat

[gate]
read_verilog -sv -lib -I gate/rtl/include gate/rtl/avp_clock_gate.v
read_verilog -sv -lib -I gate/rtl/include gate/rtl/avp_bcast_bins.v
read_verilog -sv -I gate/rtl/include gate/rtl/avp_bcast_beat.v
prep -top avp_bcast_beat

# p1_floor2 and p1_v are left unmatched so that both sit in the partition of
# bc_floor2, where the induction can use the fact that p1_v is set only in the
# cycle after p1_floor2 was loaded.
[match avp_bcast_beat]
gold-nomatch p1_floor2
gate-nomatch p1_floor2
gold-nomatch p1_v
gate-nomatch p1_v

[strategy sat]
use sat
depth 5
