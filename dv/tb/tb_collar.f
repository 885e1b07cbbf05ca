--timescale 1ps/1ps
rtl/cmb_pkg.sv
rtl/cmb_spare_rows.sv
rtl/cmb_steer.sv
rtl/cmb_check.sv
rtl/cmb_tt_word.sv
rtl/cmb_collar_core.sv
rtl/cmb_collar_2p.sv
rtl/cmb_collar_1p.sv
dv/tb/tb_collar_mem2p.sv
dv/tb/tb_collar_mem1p.sv
dv/tb/tb_collar_bench.sv
dv/tb/tb_collar.sv
