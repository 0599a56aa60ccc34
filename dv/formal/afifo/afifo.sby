[tasks]
prove
bmc
startup
clock_stop
cover

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 30
startup: mode bmc
startup: depth 32
clock_stop: mode prove
cover: mode cover
cover: depth 32
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
startup: abc bmc3
clock_stop: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -G ADDR_W=2 -DFROM_ACTIVE -DNO_RESET -DINDUCTION_HELPERS --top afifo_prove vp_sync2.v vp_ram_dp.v vp_afifo.v afifo_prove.sv
bmc: read_slang -DFROM_ACTIVE --top afifo_prove vp_sync2.v vp_ram_dp.v vp_afifo.v afifo_prove.sv
startup: read_slang --top afifo_prove vp_sync2.v vp_ram_dp.v vp_afifo.v afifo_prove.sv
clock_stop: read_slang -DCLOCK_STOP --top afifo_prove vp_sync2.v vp_ram_dp.v vp_afifo.v afifo_prove.sv
cover: read_slang -DFROM_ACTIVE --top afifo_prove vp_sync2.v vp_ram_dp.v vp_afifo.v afifo_prove.sv
prep -top afifo_prove
~prove: memory_map
~prove: opt -fast

[files]
../../../rtl/lib/vp_sync2.v
../../../rtl/lib/vp_ram_dp.v
../../../rtl/lib/vp_afifo.v
afifo_prove.sv
