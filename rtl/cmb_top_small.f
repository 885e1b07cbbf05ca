-F cmb_top.f
cmb_top_small.sv
