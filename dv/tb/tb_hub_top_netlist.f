--timescale 1ps/1ps
+define+HUB_NO_STORE_PATH
rtl/cmb_pkg.sv
rtl/cmb_hub_pkg.sv
+incdir+dv/models
dv/models/cmb_tap_driver.sv
dv/models/cmb_hub_tap_model.sv
dv/models/cmb_hub_eng_model.sv
dv/models/cmb_hub_fuse_array.sv
dv/models/fakeram7_256x34.sv
dv/tb/tb_hub_top.sv
