cmb_pkg.sv
cmb_spare_rows.sv
cmb_steer.sv
cmb_check.sv
cmb_tt_word.sv
cmb_collar_core.sv
cmb_collar_2p.sv
cmb_collar_hist.sv
