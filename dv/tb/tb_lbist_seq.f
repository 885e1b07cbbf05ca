../../rtl/cmb_lbist_pkg.sv
../../rtl/cmb_lbist_taps_pkg.sv
../../rtl/cmb_lbist_prpg.sv
../../rtl/cmb_lbist_misr.sv
../../rtl/cmb_lbist_seq.sv
../../rtl/cmb_lbist_dump.sv
tb_lbist_seq.sv
