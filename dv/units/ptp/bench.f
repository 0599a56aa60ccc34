// top: tb_ptp
+incdir+rtl/include
+incdir+dv/model
rtl/lib/vp_sync2.v
rtl/vp_ptp_rx.v
rtl/vp_ptp_tx.v
rtl/vp_ptp_master.v
rtl/vp_ptp_slave.v
rtl/vp_ptp.v
dv/checkers/vp_ptp_checker.sv
dv/checkers/vp_ptp_cover.sv
dv/units/ptp/tb_ptp.sv
dv/model/vp_model_dpi.c
dv/model/vp_model_codec.c
dv/model/vp_model_asm.c
dv/model/vp_model_time.c
dv/model/vp_model_crc.c
dv/model/vp_model_cal.c
dv/model/vp_model_servo.c
dv/model/vp_model_osc.c
