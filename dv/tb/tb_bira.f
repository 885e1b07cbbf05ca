../../rtl/cmb_pkg.sv
../../rtl/cmb_bira_lane.sv
../../rtl/cmb_bira_alloc.sv
../../rtl/cmb_bira.sv
tb_bira.sv
