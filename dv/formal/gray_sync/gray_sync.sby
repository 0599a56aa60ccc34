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
read_slang --top gray_sync_prove vp_sync2.v vp_gray_sync.v gray_sync_prove.sv
prep -top gray_sync_prove

[files]
../../../rtl/lib/vp_sync2.v
../../../rtl/lib/vp_gray_sync.v
gray_sync_prove.sv
