// top: tb_mac
+incdir+rtl/include
rtl/lib/vp_sync2.v
rtl/lib/vp_rst_sync.v
rtl/lib/vp_ram_dp.v
rtl/lib/vp_afifo.v
rtl/lib/vp_gray_sync.v
rtl/lib/vp_crc32_d16.v
rtl/vp_mac_rx.v
rtl/vp_mac_tx.v
rtl/vp_mac_stamp.v
rtl/vp_mac_link.v
rtl/vp_mac.v
dv/checkers/vp_afifo_checker.sv
dv/checkers/vp_gray_sync_checker.sv
dv/checkers/vp_mac_checker.sv
dv/checkers/vp_mac_cover.sv
dv/units/mac/tb_mac.sv
dv/units/mac/tb_mac_crc.c
