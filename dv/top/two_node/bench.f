// top: tb_two_node
-f rtl/vp_default.f
+incdir+dv/lib
+incdir+dv/top/two_node
dv/plant/vp_ext_ref.sv
dv/checkers/vp_afifo_checker.sv
dv/checkers/vp_cal_checker.sv
dv/checkers/vp_dmtd_checker.sv
dv/checkers/vp_gray_sync_checker.sv
dv/checkers/vp_hold_xfer_checker.sv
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
dv/checkers/vp_mac_checker.sv
dv/checkers/vp_osc_checker.sv
dv/checkers/vp_ptp_checker.sv
dv/checkers/vp_servo_checker.sv
dv/checkers/vp_tod_checker.sv
dv/plant/vp_plant_pkg.sv
dv/plant/vp_vcxo.sv
dv/plant/vp_spi_dac.sv
dv/plant/vp_fiber_phy.sv
dv/lib/vp_pcap_dpi.c
dv/top/two_node/tb_node.sv
dv/top/two_node/tb_two_node.sv
