rtl/cmb_pkg.sv
rtl/cmb_spare_rows.sv
rtl/cmb_steer.sv
rtl/cmb_check.sv
rtl/cmb_tt_word.sv
rtl/cmb_collar_core.sv
rtl/cmb_collar_2p.sv
dv/formal/collar/fv_collar_remap.sv
dv/formal/collar/tb_collar_remap.sv
