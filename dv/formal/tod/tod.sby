[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang --top tod_prove -DINDUCTION_HELPERS -I. vp_tod_step.v vp_tod.v tod_prove.sv
cover: read_slang --top tod_prove -I. vp_tod_step.v vp_tod.v tod_prove.sv
prep -top tod_prove

[files]
../../../rtl/include/vp_defs.vh
../../../rtl/vp_tod_step.v
../../../rtl/vp_tod.v
tod_prove.sv
