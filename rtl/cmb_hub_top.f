cmb_pkg.sv
cmb_hub_pkg.sv
cmb_sync.sv
cmb_tap.sv
cmb_bridge.sv
cmb_hub_ram.sv
cmb_hub_store.sv
cmb_hub_fuse.sv
cmb_hub_serve.sv
cmb_hub_apb.sv
cmb_hub_collect.sv
cmb_hub_regs.sv
cmb_hub_net.sv
cmb_hub_access.sv
cmb_hub_rsync.sv
cmb_hub_link.sv
cmb_hub_top.sv
