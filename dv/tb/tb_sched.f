../../rtl/cmb_pkg.sv
../../rtl/cmb_sched.sv
tb_sched.sv
