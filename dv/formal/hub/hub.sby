[tasks]
link
follow
program
marker
collect
serve
ebus
cover_link
cover_serve
cover_collect
cover_program

[options]
link: mode prove
follow: mode prove
program: mode prove
marker: mode bmc
marker: depth 116
collect: mode bmc
collect: depth 100
serve: mode prove
ebus: mode prove
cover_link: mode cover
cover_link: depth 80
cover_serve: mode cover
cover_serve: depth 100
cover_serve: skip 87
cover_collect: mode cover
cover_collect: depth 100
cover_collect: skip 93
cover_program: mode cover
cover_program: depth 118
cover_program: skip 111
link: multiclock on
follow: multiclock on
cover_link: multiclock on

[engines]
link: abc pdr
follow: abc pdr
program: abc pdr
marker: abc bmc3
collect: abc bmc3
serve: abc pdr
ebus: abc pdr
cover_link: smtbmc yices
cover_serve: smtbmc yices
cover_collect: smtbmc yices
cover_program: smtbmc yices

[script]
# the repair side needs about 85 cycles to load, so its covers skip the steps before it
# SYNTHESIS keeps the RTL's concurrent assertions out, FORMAL gives the checker its
# one-expression form, and HUB_CHECK picks the checker's assertions of the task
link: read_slang -D SYNTHESIS -D FORMAL -D HUB_LINK -D HUB_CHECK=3 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
follow: read_slang -D SYNTHESIS -D FORMAL -D HUB_LINK -D HUB_CHECK=4 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
program: read_slang -D SYNTHESIS -D FORMAL -D HUB_CHECK=56 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
marker: read_slang -D SYNTHESIS -D FORMAL -D HUB_CHECK=64 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
collect: read_slang -D SYNTHESIS -D FORMAL -D HUB_CHECK=128 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
serve: read_slang -D SYNTHESIS -D FORMAL -D HUB_CHECK=1792 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
ebus: read_slang -D SYNTHESIS -D FORMAL -D HUB_CHECK=2048 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
cover_link: read_slang -D SYNTHESIS -D FORMAL -D HUB_LINK -D HUB_COVER -D HUB_CHECK=0 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
cover_serve: read_slang -D SYNTHESIS -D FORMAL -D HUB_COVER -D HUB_COVER_SET=1 -D HUB_CHECK=0 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
cover_collect: read_slang -D SYNTHESIS -D FORMAL -D HUB_COVER -D HUB_COVER_SET=2 -D HUB_CHECK=0 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
cover_program: read_slang -D SYNTHESIS -D FORMAL -D HUB_COVER -D HUB_COVER_SET=4 -D HUB_CHECK=0 --top hub_fv cmb_pkg.sv cmb_hub_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv hub_ram_free.sv cmb_hub_store.sv cmb_hub_fuse.sv cmb_hub_serve.sv cmb_hub_apb.sv cmb_hub_collect.sv cmb_hub_regs.sv cmb_hub_net.sv cmb_hub_access.sv cmb_hub_rsync.sv cmb_hub_link.sv cmb_hub_top.sv cmb_hub_top_small.sv cmb_hub_props.sv hub_fv.sv
prep -top hub_fv

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_hub_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_tap.sv
../../../rtl/cmb_bridge.sv
hub_ram_free.sv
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
hub_fv.sv
