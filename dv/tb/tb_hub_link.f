rtl/cmb_pkg.sv
rtl/cmb_hub_pkg.sv
rtl/cmb_sync.sv
rtl/cmb_tap.sv
rtl/cmb_bridge.sv
rtl/cmb_hub_net.sv
rtl/cmb_hub_access.sv
rtl/cmb_hub_rsync.sv
rtl/cmb_hub_link.sv
dv/tb/tb_hub_link.sv
