// top: tb_servo
+incdir+rtl/include
+incdir+dv/model
rtl/vp_servo_mult.v
rtl/vp_servo_loop.v
rtl/vp_servo_step.v
rtl/vp_servo_ext.v
rtl/vp_servo_fsm.v
rtl/vp_servo.v
dv/checkers/vp_servo_cover.sv
dv/units/servo/tb_servo.sv
dv/model/vp_model_crc.c
dv/model/vp_model_time.c
dv/model/vp_model_codec.c
dv/model/vp_model_cal.c
dv/model/vp_model_asm.c
dv/model/vp_model_servo.c
dv/model/vp_model_osc.c
dv/model/vp_model_dpi.c
