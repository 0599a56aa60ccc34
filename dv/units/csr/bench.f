// top: tb_csr
+incdir+rtl/include
rtl/lib/vp_rst_sync.v
rtl/vp_csr_count.v
rtl/vp_csr.v
rtl/vp_csr_read.v
dv/checkers/vp_csr_checker.sv
dv/checkers/vp_csr_cover.sv
dv/units/csr/tb_csr.sv
dv/units/csr/tb_csr_regs.c
