// top: tb_osc
+incdir+rtl/include
rtl/lib/vp_rst_sync.v
rtl/vp_osc_spi.v
rtl/vp_osc.v
dv/checkers/vp_osc_checker.sv
dv/checkers/vp_osc_cover.sv
dv/units/osc/tb_osc.sv
