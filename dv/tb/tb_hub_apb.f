../../rtl/cmb_hub_pkg.sv
../../rtl/cmb_hub_apb.sv
tb_hub_apb.sv
