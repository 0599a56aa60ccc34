// top: tb_dmtd
+incdir+rtl/include
rtl/lib/vp_sync2.v
rtl/lib/vp_rst_sync.v
dv/plant/vp_dmtd_sampler_meta.sv
rtl/lib/vp_hold_xfer.v
rtl/vp_dmtd_chan.v
rtl/vp_dmtd_pair.v
rtl/vp_dmtd_avg.v
rtl/vp_dmtd_stamp.v
rtl/vp_dmtd.v
dv/checkers/vp_hold_xfer_checker.sv
dv/checkers/vp_dmtd_checker.sv
dv/checkers/vp_dmtd_cover.sv
dv/units/dmtd/tb_dmtd_dut.sv
dv/units/dmtd/tb_dmtd.sv
