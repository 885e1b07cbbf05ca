../../rtl/cmb_pkg.sv
../../rtl/cmb_fault.sv
tb_fault.sv
