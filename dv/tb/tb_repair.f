../../rtl/cmb_pkg.sv
../../rtl/cmb_repair_flow.sv
../../rtl/cmb_repair.sv
tb_repair.sv
