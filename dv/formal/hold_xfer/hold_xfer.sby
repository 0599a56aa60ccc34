[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top hold_xfer_prove vp_sync2.v vp_rst_sync.v vp_hold_xfer.v hold_xfer_prove.sv
prep -top hold_xfer_prove

[files]
../../../rtl/lib/vp_sync2.v
../../../rtl/lib/vp_rst_sync.v
../../../rtl/lib/vp_hold_xfer.v
hold_xfer_prove.sv
