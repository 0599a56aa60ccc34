// top: tb_single_node
-f rtl/vp_default.f
+incdir+dv/model
+incdir+dv/top/single_node
dv/checkers/vp_afifo_checker.sv
dv/checkers/vp_gray_sync_checker.sv
dv/checkers/vp_hold_xfer_checker.sv
dv/checkers/vp_mac_checker.sv
dv/checkers/vp_ptp_checker.sv
dv/checkers/vp_tod_checker.sv
dv/checkers/vp_dmtd_checker.sv
dv/checkers/vp_cal_checker.sv
dv/checkers/vp_servo_checker.sv
dv/checkers/vp_osc_checker.sv
dv/checkers/vp_invariant_checker.sv
dv/checkers/vp_mac_cover.sv
dv/checkers/vp_ptp_cover.sv
dv/checkers/vp_tod_cover.sv
dv/checkers/vp_dmtd_cover.sv
dv/checkers/vp_cal_cover.sv
dv/checkers/vp_servo_cover.sv
dv/checkers/vp_osc_cover.sv
dv/checkers/vp_csr_cover.sv
dv/checkers/vp_top_cover.sv
dv/plant/vp_spi_dac.sv
dv/model/vp_model_dpi.c
dv/model/vp_model_codec.c
dv/model/vp_model_asm.c
dv/model/vp_model_time.c
dv/model/vp_model_crc.c
dv/model/vp_model_cal.c
dv/model/vp_model_servo.c
dv/model/vp_model_osc.c
dv/model/vp_model_stamp.c
dv/model/vp_model_stamp_dpi.c
dv/top/single_node/sn_zlib.c
dv/top/single_node/sn_regs.c
-CFLAGS -I../../../sw
-CFLAGS -I../../../dv/lib
-CFLAGS -I../../../dv/model
dv/top/single_node/sn_pkg.sv
dv/top/single_node/tb_single_node.sv
