--timescale 1ps/1ps
+incdir+../models
../../rtl/cmb_pkg.sv
../../rtl/cmb_spare_rows.sv
../../rtl/cmb_steer.sv
../../rtl/cmb_check.sv
../../rtl/cmb_tt_word.sv
../../rtl/cmb_collar_core.sv
../../rtl/cmb_collar_2p.sv
../../rtl/cmb_transparent.sv
../models/cmb_sram_2p_model.sv
tb_tt_bench.sv
tb_tt_sweep.sv
tb_tt.sv
