../../rtl/cmb_pkg.sv
../../rtl/cmb_repair.sv
tb_repair.sv
