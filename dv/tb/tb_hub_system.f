--timescale 1ps/1ps
-F rtl/cmb_hub_top.f
rtl/cmb_spare_rows.sv
rtl/cmb_steer.sv
rtl/cmb_check.sv
rtl/cmb_tt_word.sv
rtl/cmb_collar_core.sv
rtl/cmb_collar_2p.sv
rtl/cmb_collar_1p.sv
rtl/cmb_march_seq.sv
rtl/cmb_march_tree.sv
rtl/cmb_march_order.sv
rtl/cmb_march.sv
rtl/cmb_ijtag.sv
rtl/cmb_access.sv
rtl/cmb_regs_pkg.sv
rtl/cmb_regs_read.sv
rtl/cmb_regs.sv
rtl/cmb_repair_flow.sv
rtl/cmb_repair.sv
rtl/cmb_qsc.sv
rtl/cmb_ecc.sv
rtl/cmb_sched_win.sv
rtl/cmb_sched.sv
rtl/cmb_transparent.sv
rtl/cmb_bira_lane.sv
rtl/cmb_bira_alloc.sv
rtl/cmb_bira.sv
rtl/cmb_fault.sv
rtl/cmb_top.sv
rtl/cmb_top_small.sv
rtl/cmb_lbist_pkg.sv
rtl/cmb_lbist_taps_pkg.sv
rtl/cmb_lbist_ijtag.sv
rtl/cmb_lbist_access.sv
rtl/cmb_lbist_regs.sv
rtl/cmb_lbist_sched.sv
rtl/cmb_lbist_ctrl.sv
rtl/cmb_lbist_seq.sv
rtl/cmb_lbist_prpg.sv
rtl/cmb_lbist_misr.sv
rtl/cmb_lbist_dump.sv
rtl/cmb_lbist_top.sv
+incdir+dv/models
dv/models/cmb_sram_2p_model.sv
dv/models/cmb_sram_1p_model.sv
dv/models/cmb_lbist_seg_model.sv
dv/models/cmb_hub_fuse_array.sv
dv/models/cmb_hub_tap_model.sv
dv/tb/tb_hub_system.sv
