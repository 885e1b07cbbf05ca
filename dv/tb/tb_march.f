../../rtl/cmb_pkg.sv
../../rtl/cmb_march_seq.sv
../../rtl/cmb_march_tree.sv
../../rtl/cmb_march_order.sv
../../rtl/cmb_march.sv
tb_march.sv
