-F cmb_hub_top.f
cmb_hub_top_small.sv
