--timescale 1ps/1ps
-F rtl/cmb_hub_top.f
dv/models/cmb_hub_fuse_array.sv
dv/models/cmb_hub_tap_model.sv
dv/jtag/tb_hub_ocd.sv
