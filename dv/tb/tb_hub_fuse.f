../../rtl/cmb_hub_pkg.sv
../../rtl/cmb_hub_ram.sv
../models/fakeram7_256x34.sv
../../rtl/cmb_hub_store.sv
../../rtl/cmb_hub_fuse.sv
tb_hub_fuse.sv
