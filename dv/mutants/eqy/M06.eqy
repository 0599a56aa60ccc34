# t2_tag_r is loaded in the cycle before every use, whatever its reset value
[gold]
read_verilog -sv -Igold/include gold/vp_mac_tx.v gold/lib/vp_crc32_d16.v
prep -top vp_mac_tx

[gate]
read_verilog -sv -Igate/include gate/vp_mac_tx.v gate/lib/vp_crc32_d16.v
prep -top vp_mac_tx

[match *]
gold-nomatch t2_tag_r
gate-nomatch t2_tag_r
gold-nomatch t2_valid_r
gate-nomatch t2_valid_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
