--timescale 1ps/1ps
rtl/cmb_pkg.sv
dv/tb/tb_reset_x.sv
