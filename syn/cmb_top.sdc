# times in ps, the unit of the ASAP7 libraries

current_design cmb_top

# clocks
set clk_period 2083
set tck_period 20000

create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name tck_i -period $tck_period [get_ports tck_i]

# port delays refer to a virtual copy of the engine clock, so the clock tree
# latency of the block is not handed to its input paths as extra time
create_clock -name clk_v -period $clk_period

set_clock_groups -asynchronous -group [get_clocks {clk_i clk_v}] -group [get_clocks tck_i]

# collar ports
# The engine and the macros share the cycle with the collar, which keeps 30% of it.
# Requests leave the engine late (40%) and the macro needs 30% for setup and wiring.
# Read data leaves the macro after its access time (45%), and the engine keeps 25% to capture it.
set engine_in_max [expr {0.40 * $clk_period}]
set engine_in_min [expr {0.05 * $clk_period}]
set engine_out_max [expr {0.25 * $clk_period}]
set engine_out_min 0
set macro_in_max [expr {0.45 * $clk_period}]
set macro_in_min [expr {0.10 * $clk_period}]
set macro_out_max [expr {0.30 * $clk_period}]
set macro_out_min [expr {-0.02 * $clk_period}]

set engine_inputs [get_ports {eng_hist_*_i eng_hash_*_i eng_huff_*_i}]
set engine_outputs [get_ports {eng_hist_*_o eng_hash_*_o eng_huff_*_o}]
set macro_inputs [get_ports {mem_hist_*_i mem_hash_*_i mem_huff_*_i}]
set macro_outputs [get_ports {mem_hist_*_o mem_hash_*_o mem_huff_*_o}]

set_input_delay -max $engine_in_max -clock clk_v $engine_inputs
set_input_delay -min $engine_in_min -clock clk_v $engine_inputs
set_output_delay -max $engine_out_max -clock clk_v $engine_outputs
set_output_delay -min $engine_out_min -clock clk_v $engine_outputs
set_input_delay -max $macro_in_max -clock clk_v $macro_inputs
set_input_delay -min $macro_in_min -clock clk_v $macro_inputs
set_output_delay -max $macro_out_max -clock clk_v $macro_outputs
set_output_delay -min $macro_out_min -clock clk_v $macro_outputs

# APB, fuse box and the other engine-domain ports
set system_in_max [expr {0.50 * $clk_period}]
set system_in_min [expr {0.05 * $clk_period}]
set system_out_max [expr {0.50 * $clk_period}]
set system_out_min 0

set system_inputs [get_ports {
  rst_ni post_en_i post_budget_i*
  psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
  fuse_ack_i fuse_data_i* fuse_err_i
  qsc_ack_i stream_live_i* ecc_ce_i* ecc_ue_i*
}]
set system_outputs [get_ports {
  prdata_o* pready_o pslverr_o
  fuse_req_o fuse_addr_o*
  qsc_req_o qsc_streams_o* qsc_tables_o mem_ready_o mce_o stream_fence_o* job_retry_o* irq_o
}]

set_input_delay -max $system_in_max -clock clk_v $system_inputs
set_input_delay -min $system_in_min -clock clk_v $system_inputs
set_output_delay -max $system_out_max -clock clk_v $system_outputs
set_output_delay -min $system_out_min -clock clk_v $system_outputs

# TAP ports
# TMS and TDI come from the upstream TDO, which changes on the falling edge of TCK.
# TDO changes on the falling edge here and is taken on the rising edge downstream.
set tap_in_max [expr {0.20 * $tck_period}]
set tap_in_min [expr {0.02 * $tck_period}]
set tap_out_max [expr {0.20 * $tck_period}]
set tap_out_min 0

set_input_delay -max $tap_in_max -clock tck_i -clock_fall [get_ports {tms_i tdi_i}]
set_input_delay -min $tap_in_min -clock tck_i -clock_fall [get_ports {tms_i tdi_i}]
set_input_delay -max $tap_in_max -clock tck_i [get_ports trst_ni]
set_input_delay -min $tap_in_min -clock tck_i [get_ports trst_ni]
set_output_delay -max $tap_out_max -clock tck_i [get_ports {tdo_o tdo_oe_o}]
set_output_delay -min $tap_out_min -clock tck_i [get_ports {tdo_o tdo_oe_o}]

# static straps
# The straps are tied at the board and only sampled after reset release, so no path from them is timed.
set_false_path -from [get_ports {post_en_i post_budget_i*}]
