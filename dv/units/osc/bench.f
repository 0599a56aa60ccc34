// top: tb_osc
+incdir+rtl/include
+incdir+dv/model
rtl/lib/vp_rst_sync.v
rtl/vp_osc_spi.v
rtl/vp_osc.v
dv/checkers/vp_osc_checker.sv
dv/checkers/vp_invariant_checker.sv
dv/checkers/vp_osc_cover.sv
dv/units/osc/tb_osc.sv
dv/model/vp_model_crc.c
dv/model/vp_model_time.c
dv/model/vp_model_codec.c
dv/model/vp_model_cal.c
dv/model/vp_model_asm.c
dv/model/vp_model_servo.c
dv/model/vp_model_osc.c
dv/model/vp_model_dpi.c
