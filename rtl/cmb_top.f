cmb_pkg.sv
cmb_sync.sv
cmb_spare_rows.sv
cmb_steer.sv
cmb_check.sv
cmb_tt_word.sv
cmb_collar_core.sv
cmb_collar_2p.sv
cmb_collar_1p.sv
cmb_march_seq.sv
cmb_march_tree.sv
cmb_march_order.sv
cmb_march.sv
cmb_tap.sv
cmb_ijtag.sv
cmb_bridge.sv
cmb_access.sv
cmb_regs_pkg.sv
cmb_regs_read.sv
cmb_regs.sv
cmb_repair_flow.sv
cmb_repair.sv
cmb_qsc.sv
cmb_ecc.sv
cmb_sched_win.sv
cmb_sched.sv
cmb_transparent.sv
cmb_bira_lane.sv
cmb_bira_alloc.sv
cmb_bira.sv
cmb_fault.sv
cmb_top.sv
