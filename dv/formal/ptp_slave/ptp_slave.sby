[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 6
progress: mode prove
progress: depth 10
cover: mode cover
cover: depth 25

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal formal_anyconst.v
prove: read_slang -DINDUCTION_HELPERS --top ptp_slave_prove -I. vp_ptp_slave.v ptp_slave_prove.sv
progress: read_slang -DINDUCTION_HELPERS -DPROGRESS --top ptp_slave_prove -I. vp_ptp_slave.v ptp_slave_prove.sv
cover: read_slang --top ptp_slave_prove -I. vp_ptp_slave.v ptp_slave_prove.sv
prep -top ptp_slave_prove

[files]
../lib/formal_anyconst.v
../../../rtl/include/vp_defs.vh
../../../rtl/include/vp_ptp_defs.vh
../../../rtl/vp_ptp_slave.v
ptp_slave_prove.sv
