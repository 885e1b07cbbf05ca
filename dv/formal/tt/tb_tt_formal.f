--timescale 1ps/1ps
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_spare_rows.sv
../../../rtl/cmb_steer.sv
../../../rtl/cmb_check.sv
../../../rtl/cmb_tt_word.sv
../../../rtl/cmb_collar_core.sv
../../../rtl/cmb_collar_2p.sv
fv_tt.sv
tb_tt_formal.sv
