[tasks]
safety
live
live_bmc
cover

[options]
safety: mode prove
live: mode prove
live_bmc: mode bmc
live_bmc: depth 90
cover: mode cover
cover: depth 60
multiclock on

[engines]
safety: abc pdr
live: abc pdr
live_bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
live live_bmc: read_slang -DSYNTHESIS -DLIVE cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
safety: read_slang -DSYNTHESIS cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
cover: read_slang -DSYNTHESIS cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
prep -top bridge_fv

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_bridge.sv
bridge_fv.sv
