# asks_r is only read through cap_cal_r, which is low in the first cycle after reset
[gold]
read_verilog -sv -Igold/include gold/vp_servo.v gold/vp_servo_step.v gold/vp_servo_fsm.v gold/vp_servo_ext.v
read_verilog -sv -lib -Igold/include gold/vp_servo_loop.v gold/vp_servo_mult.v
prep -top vp_servo

[gate]
read_verilog -sv -Igate/include gate/vp_servo.v gate/vp_servo_step.v gate/vp_servo_fsm.v gate/vp_servo_ext.v
read_verilog -sv -lib -Igate/include gate/vp_servo_loop.v gate/vp_servo_mult.v
prep -top vp_servo

[match *]
gold-nomatch *asks_r
gate-nomatch *asks_r
gold-nomatch cap_cal_r
gate-nomatch cap_cal_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
