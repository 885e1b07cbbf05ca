--timescale 1ps/1ps
+define+LBIST_NETLIST
rtl/cmb_lbist_pkg.sv
+incdir+dv/models
dv/models/cmb_apb_driver.sv
dv/models/cmb_tap_driver.sv
dv/models/cmb_lbist_rom_model.sv
dv/models/cmb_lbist_jobsched_model.sv
dv/models/cmb_lbist_seg_model.sv
dv/tb/tb_lbist_top.sv
dv/tb/cmb_lbist_cover.sv
