--timescale 1ps/1ps
rtl/cmb_pkg.sv
rtl/cmb_hub_pkg.sv
dv/models/cmb_hub_fuse_array.sv
dv/models/cmb_hub_tap_model.sv
dv/models/fakeram7_256x34.sv
dv/tb/tb_hub_jtag.sv
