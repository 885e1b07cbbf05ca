--timescale 1ps/1ps
-F rtl/cmb_top_small.f
+incdir+dv/models
dv/models/cmb_sram_2p_model.sv
dv/models/cmb_sram_1p_model.sv
dv/models/cmb_fuse_model.sv
dv/jtag/tb_jtag.sv
