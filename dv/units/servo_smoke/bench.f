// top: tb_servo_smoke
+incdir+rtl/include
rtl/vp_servo_mult.v
rtl/vp_servo_loop.v
rtl/vp_servo_step.v
rtl/vp_servo_ext.v
rtl/vp_servo_fsm.v
rtl/vp_servo.v
rtl/vp_osc_spi.v
rtl/vp_osc.v
dv/checkers/vp_servo_checker.sv
dv/checkers/vp_osc_checker.sv
dv/checkers/vp_servo_cover.sv
dv/checkers/vp_osc_cover.sv
dv/plant/vp_spi_dac.sv
dv/units/servo_smoke/tb_servo_smoke.sv
