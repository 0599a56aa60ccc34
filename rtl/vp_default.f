+incdir+rtl/include
rtl/lib/vp_afifo.v
rtl/lib/vp_crc32_d16.v
rtl/lib/vp_dmtd_sampler.v
rtl/lib/vp_gray_sync.v
rtl/lib/vp_hold_xfer.v
rtl/lib/vp_pulse_sync.v
rtl/lib/vp_ram_dp.v
rtl/lib/vp_rst_sync.v
rtl/lib/vp_sync2.v
rtl/vp_cal.v
rtl/vp_cal_div.v
rtl/vp_cal_median.v
rtl/vp_cal_mul.v
rtl/vp_csr.v
rtl/vp_csr_count.v
rtl/vp_csr_read.v
rtl/vp_dmtd.v
rtl/vp_dmtd_avg.v
rtl/vp_dmtd_chan.v
rtl/vp_dmtd_pair.v
rtl/vp_dmtd_stamp.v
rtl/vp_mac.v
rtl/vp_mac_link.v
rtl/vp_mac_rx.v
rtl/vp_mac_stamp.v
rtl/vp_mac_tx.v
rtl/vp_osc.v
rtl/vp_osc_spi.v
rtl/vp_ptp.v
rtl/vp_ptp_master.v
rtl/vp_ptp_rx.v
rtl/vp_ptp_slave.v
rtl/vp_ptp_tx.v
rtl/vp_servo.v
rtl/vp_servo_ext.v
rtl/vp_servo_fsm.v
rtl/vp_servo_loop.v
rtl/vp_servo_mult.v
rtl/vp_servo_step.v
rtl/vp_tod.v
rtl/vp_tod_ext.v
rtl/vp_tod_step.v
rtl/vp_top.v
