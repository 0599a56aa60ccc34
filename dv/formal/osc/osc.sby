[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top osc_prove -I. vp_osc_spi.v vp_osc.v osc_prove.sv
prep -top osc_prove

[files]
../../../rtl/include/vp_defs.vh
../../../rtl/vp_osc_spi.v
../../../rtl/vp_osc.v
osc_prove.sv
