+incdir+rtl/include
+incdir+dv/model
rtl/vp_cal_div.v
rtl/vp_cal_median.v
rtl/vp_cal_mul.v
rtl/vp_cal.v
dv/checkers/vp_cal_checker.sv
dv/checkers/vp_cal_cover.sv
dv/units/cal/tb_cal.sv
dv/model/vp_model_crc.c
dv/model/vp_model_time.c
dv/model/vp_model_codec.c
dv/model/vp_model_cal.c
dv/model/vp_model_asm.c
dv/model/vp_model_servo.c
dv/model/vp_model_osc.c
dv/model/vp_model_dpi.c
