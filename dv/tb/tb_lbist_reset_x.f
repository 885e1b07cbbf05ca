--timescale 1ps/1ps
rtl/cmb_lbist_pkg.sv
dv/tb/tb_lbist_reset_x.sv
