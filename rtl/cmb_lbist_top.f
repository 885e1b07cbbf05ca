cmb_lbist_pkg.sv
cmb_lbist_taps_pkg.sv
cmb_pkg.sv
cmb_sync.sv
cmb_tap.sv
cmb_bridge.sv
cmb_qsc.sv
cmb_lbist_ijtag.sv
cmb_lbist_access.sv
cmb_lbist_regs.sv
cmb_lbist_sched.sv
cmb_lbist_ctrl.sv
cmb_lbist_seq.sv
cmb_lbist_prpg.sv
cmb_lbist_misr.sv
cmb_lbist_dump.sv
cmb_lbist_top.sv
