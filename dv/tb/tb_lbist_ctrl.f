../../rtl/cmb_pkg.sv
../../rtl/cmb_qsc.sv
../../rtl/cmb_lbist_pkg.sv
../../rtl/cmb_lbist_ctrl.sv
../../rtl/cmb_lbist_sched.sv
../models/cmb_lbist_rom_model.sv
tb_lbist_ctrl.sv
