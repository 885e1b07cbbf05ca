../../rtl/cmb_pkg.sv
../../rtl/cmb_qsc.sv
../../rtl/cmb_ecc.sv
../../rtl/cmb_sched_win.sv
../../rtl/cmb_sched.sv
tb_sched.sv
