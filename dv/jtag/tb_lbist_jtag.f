--timescale 1ps/1ps
-F rtl/cmb_lbist_top.f
dv/models/cmb_lbist_seg_model.sv
dv/jtag/tb_lbist_jtag.sv
