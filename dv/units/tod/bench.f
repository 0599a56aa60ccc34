+incdir+rtl/include
rtl/lib/vp_sync2.v
rtl/vp_tod_step.v
rtl/vp_tod_ext.v
rtl/vp_tod.v
dv/checkers/vp_tod_checker.sv
dv/checkers/vp_invariant_checker.sv
dv/checkers/vp_tod_cover.sv
dv/units/tod/tb_tod.sv
