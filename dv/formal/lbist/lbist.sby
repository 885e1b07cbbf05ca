[tasks]
segment
handshake
post
run
abort
dump
cover

[options]
segment: mode prove
handshake: mode prove
post: mode bmc
post: depth 60
run: mode bmc
run: depth 45
abort: mode bmc
abort: depth 45
dump: mode bmc
dump: depth 44
cover: mode cover
cover: depth 50

[engines]
segment: abc pdr
handshake: abc pdr
post: abc bmc3
run: abc bmc3
abort: abc bmc3
dump: abc bmc3
cover: smtbmc yices

[script]
# SYNTHESIS keeps the RTL's concurrent assertions out, FORMAL gives the checker its
# one-expression form, and LBIST_CHECK picks the checker's assertions of the task
segment: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=31 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
handshake: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=196608 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
post: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=1113696 -G NO_SW=1 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
run: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=65248 -G NO_POST=1 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
abort: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=256 -G NO_POST=1 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
dump: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=786432 -G NO_POST=1 -G DUMP_ONLY=1 -G MAX_P=1 -G MAX_G=1 -G MAX_D=1 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D LBIST_CHECK=0 -D LBIST_COVER -G NO_POST=1 -G DUMP_ONLY=1 -G MAX_P=1 -G MAX_G=1 -G MAX_D=1 --top lbist_fv cmb_pkg.sv cmb_lbist_pkg.sv cmb_lbist_taps_pkg.sv cmb_sync.sv cmb_tap.sv cmb_bridge.sv cmb_qsc.sv cmb_lbist_ijtag.sv cmb_lbist_access.sv cmb_lbist_regs.sv cmb_lbist_sched.sv cmb_lbist_ctrl.sv cmb_lbist_seq.sv cmb_lbist_prpg.sv cmb_lbist_misr.sv cmb_lbist_dump.sv cmb_lbist_top.sv cmb_lbist_props.sv lbist_fv.sv
prep -top lbist_fv

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_lbist_pkg.sv
../../../rtl/cmb_lbist_taps_pkg.sv
../../../rtl/cmb_sync.sv
../../../rtl/cmb_tap.sv
../../../rtl/cmb_bridge.sv
../../../rtl/cmb_qsc.sv
../../../rtl/cmb_lbist_ijtag.sv
../../../rtl/cmb_lbist_access.sv
../../../rtl/cmb_lbist_regs.sv
../../../rtl/cmb_lbist_sched.sv
../../../rtl/cmb_lbist_ctrl.sv
../../../rtl/cmb_lbist_seq.sv
../../../rtl/cmb_lbist_prpg.sv
../../../rtl/cmb_lbist_misr.sv
../../../rtl/cmb_lbist_dump.sv
../../../rtl/cmb_lbist_top.sv
../../tb/cmb_lbist_props.sv
lbist_fv.sv
