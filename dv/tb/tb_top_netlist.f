--timescale 1ps/1ps
+define+CMB_SMALL
+define+CMB_NETLIST
rtl/cmb_pkg.sv
+incdir+dv/models
dv/models/cmb_sram_2p_model.sv
dv/models/cmb_sram_1p_model.sv
dv/models/cmb_fuse_model.sv
dv/models/cmb_eng_2p_model.sv
dv/models/cmb_eng_1p_model.sv
dv/models/cmb_apb_driver.sv
dv/models/cmb_tap_driver.sv
dv/models/cmb_jobsched_model.sv
dv/models/cmb_ecc_gen.sv
dv/tb/tb_top.sv
