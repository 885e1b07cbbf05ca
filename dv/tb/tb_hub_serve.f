../../rtl/cmb_hub_pkg.sv
../../rtl/cmb_hub_ram.sv
../models/fakeram7_256x34.sv
../../rtl/cmb_hub_store.sv
../../rtl/cmb_hub_serve.sv
tb_hub_serve.sv
