[gold]
read_verilog -sv -lib -I gold/rtl/include gold/rtl/avp_clock_gate.v
read_verilog -sv -I gold/rtl/include gold/rtl/avp_crc32_64.v
prep -top avp_crc32_64

[gate]
read_verilog -sv -lib -I gate/rtl/include gate/rtl/avp_clock_gate.v
read_verilog -sv -I gate/rtl/include gate/rtl/avp_crc32_64.v
prep -top avp_crc32_64

[strategy sat]
use sat
depth 5
