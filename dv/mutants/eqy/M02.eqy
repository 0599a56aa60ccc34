# the mutated mask is wider than the port and is cut back to VP_MEDIAN_W bits on assignment
[gold]
read_verilog -sv -Igold/include gold/vp_cal.v
read_verilog -sv -lib -Igold/include gold/vp_cal_div.v gold/vp_cal_median.v gold/vp_cal_mul.v
prep -top vp_cal

[gate]
read_verilog -sv -Igate/include gate/vp_cal.v
read_verilog -sv -lib -Igate/include gate/vp_cal_div.v gate/vp_cal_median.v gate/vp_cal_mul.v
prep -top vp_cal

[strategy sat]
use sat
depth 5
