--timescale 1ps/1ps
-F rtl/cmb_hub_top.f
dv/tb/cmb_hub_props.sv
dv/tb/cmb_hub_cover.sv
dv/models/cmb_hub_fuse_array.sv
dv/models/cmb_hub_tap_model.sv
dv/tb/tb_hub_jtag.sv
