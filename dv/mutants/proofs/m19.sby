[options]
mode prove
multiclock on

[engines]
abc pdr -l

[script]
read_slang -DSYNTHESIS -DSHORT_RESET cmb_pkg.sv cmb_sync.sv cmb_bridge.sv bridge_fv.sv m19_fv.sv --top bridge_fv
prep -top bridge_fv

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_bridge.sv
../../formal/bridge/bridge_fv.sv
m19_fv.sv
