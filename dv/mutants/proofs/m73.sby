[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -D HUB_CHECK=0 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv m73_fv.sv
prep -top hub_fv
# the TAP side stays in reset in this environment, so the bridge's request is cut free to let
# commands and window accesses come from both ports
cutpoint w:u_small.u_top.bridge_req

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_hub_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_tap.sv
../../../rtl/cmb_bridge.sv
../../formal/hub/hub_ram_free.sv
../../../rtl/cmb_hub_store.sv
../../../rtl/cmb_hub_fuse.sv
../../../rtl/cmb_hub_serve.sv
../../../rtl/cmb_hub_apb.sv
../../../rtl/cmb_hub_collect.sv
../../../rtl/cmb_hub_regs.sv
../../../rtl/cmb_hub_net.sv
../../../rtl/cmb_hub_access.sv
../../../rtl/cmb_hub_rsync.sv
../../../rtl/cmb_hub_link.sv
../../../rtl/cmb_hub_top.sv
../../../rtl/cmb_hub_top_small.sv
../../tb/cmb_hub_props.sv
../../formal/hub/hub_fv.sv
m73_fv.sv
