[tasks]
safety
reset
live
cover

[options]
safety: mode prove
reset: mode prove
live: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
# -l turns off the anytime schedule of pdr, which gives up at growing time limits and starts again
safety: abc pdr -l
reset: abc pdr -l
live: abc pdr -l
cover: smtbmc yices

[script]
live: read_slang -DSYNTHESIS -DLIVE cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
safety: read_slang -DSYNTHESIS cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
reset: read_slang -DSYNTHESIS -DSHORT_RESET cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
cover: read_slang -DSYNTHESIS cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv --top bridge_fv
prep -top bridge_fv

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_bridge.sv
bridge_fv.sv
