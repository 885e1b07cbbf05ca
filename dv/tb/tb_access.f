rtl/cmb_pkg.sv
rtl/cmb_sync.sv
rtl/cmb_tap.sv
rtl/cmb_ijtag.sv
rtl/cmb_bridge.sv
rtl/cmb_access.sv
rtl/cmb_regs_pkg.sv
rtl/cmb_regs_read.sv
rtl/cmb_regs.sv
dv/tb/tb_access.sv
