[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top m55_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv m55_fv.sv
prep -top m55_fv

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_lbist_pkg.sv
../../../rtl/cmb_lbist_taps_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_tap.sv
../../../rtl/cmb_bridge.sv
../../../rtl/cmb_qsc.sv
../../../rtl/cmb_lbist_ijtag.sv
../../../rtl/cmb_lbist_access.sv
../../../rtl/cmb_lbist_regs.sv
../../../rtl/cmb_lbist_sched.sv
../../../rtl/cmb_lbist_ctrl.sv
../../../rtl/cmb_lbist_seq.sv
../../../rtl/cmb_lbist_prpg.sv
../../../rtl/cmb_lbist_misr.sv
../../../rtl/cmb_lbist_dump.sv
../../../rtl/cmb_lbist_top.sv
m55_fv.sv
