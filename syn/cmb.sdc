# times in ps, the unit of the ASAP7 libraries

# clocks
set clk_period 2083
set tck_period 20000

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# port delays refer to a virtual copy of the engine clock, so the clock tree
# latency of the block is not handed to its input paths as extra time
create_clock -name clk_v -period $clk_period

set has_tap [llength [get_ports -quiet tck_i]]
set has_hub [llength [get_ports -quiet port_tdo_i*]]
if {$has_tap} {
  create_clock -name tck_i -period $tck_period [get_ports tck_i]
}

# crossings between TCK and the engine clock
# The clocks have no phase relation, so every path between them is held to one
# clk_i period of data path alone, without the latency of either clock tree,
# and hold is not checked. A word that crosses with a handshake (bridge request
# fields, held status and diagnostic words, snapshots) is taken two edges of
# its capturing clock after the first synchronizer flop takes its request or
# acknowledge. With the request under the same bound, the word then settles
# with at least one clk_i period to spare.
if {$has_tap} {
  set crossing_max $clk_period
  set engine_clocks [get_clocks {clk_i clk_v}]

  # request fields and requests settle within one engine cycle
  set_max_delay -ignore_clock_latency -from [get_clocks tck_i] -to $engine_clocks $crossing_max
  # held words and acknowledges settle within one engine cycle
  set_max_delay -ignore_clock_latency -from $engine_clocks -to [get_clocks tck_i] $crossing_max
  # asynchronous clocks have no hold relation
  set_false_path -hold -from [get_clocks tck_i] -to $engine_clocks
  # asynchronous clocks have no hold relation
  set_false_path -hold -from $engine_clocks -to [get_clocks tck_i]
}

# delays on the virtual clock, for the ports of a group that the design has
proc set_port_budget {direction ports max min} {
  if {[llength $ports] == 0} {
    return
  }
  set_${direction}_delay -max $max -clock clk_v $ports
  set_${direction}_delay -min $min -clock clk_v $ports
}

# macro figures
# The history and hash-head macros are padded onto fakeram7_2048x39 and the
# Huffman macros onto fakeram_512x8. Their Liberty files give the same figures
# for every pin (0.218 ns clock to read data, 0.050 ns setup and hold, typical
# corner only).
set macro_access 218
set macro_setup 50
set macro_hold 50

# Wiring between a collar and its macro, and the skew between their clocks,
# are allowed 150 ps. The earliest read data is taken as half the access time
# because the macro has no fast-corner model.
set macro_wire 150
set macro_in_max [expr {$macro_access + $macro_wire}]
set macro_in_min [expr {0.5 * $macro_access}]
set macro_out_max [expr {$macro_setup + $macro_wire}]
set macro_out_min [expr {-$macro_hold}]

# engine ports
# The collar keeps 30% of the cycle on each functional path and the engine
# gets the rest, so its request is due after 1258 ps and it needs the read
# data 1090 ps before the next edge.
set collar_share [expr {0.30 * $clk_period}]
set engine_in_max [expr {$clk_period - $collar_share - $macro_out_max}]
set engine_in_min [expr {0.05 * $clk_period}]
set engine_out_max [expr {$clk_period - $collar_share - $macro_in_max}]
set engine_out_min 0

set engine_inputs [get_ports -quiet {eng_hist_*_i eng_hash_*_i eng_huff_*_i}]
set engine_outputs [get_ports -quiet {eng_hist_*_o eng_hash_*_o eng_huff_*_o}]
set macro_inputs [get_ports -quiet {mem_hist_*_i mem_hash_*_i mem_huff_*_i}]
set macro_outputs [get_ports -quiet {mem_hist_*_o mem_hash_*_o mem_huff_*_o}]

set_port_budget input $engine_inputs $engine_in_max $engine_in_min
set_port_budget output $engine_outputs $engine_out_max $engine_out_min
set_port_budget input $macro_inputs $macro_in_max $macro_in_min
set_port_budget output $macro_outputs $macro_out_max $macro_out_min

# APB, fuse box, scheduler and error ports of the block
set system_in_max [expr {0.50 * $clk_period}]
set system_in_min [expr {0.05 * $clk_period}]
set system_out_max [expr {0.50 * $clk_period}]
set system_out_min 0

set system_inputs [get_ports -quiet {
  rst_ni post_en_i post_budget_i* lbist_post_en_i
  psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
  fuse_ack_i fuse_data_i* fuse_err_i
  qsc_ack_i stream_live_i* ecc_ce_i* ecc_ue_i*
  rom_rsp_i* seg_live_i*
}]
set system_outputs [get_ports -quiet {
  prdata_o* pready_o pslverr_o
  fuse_req_o fuse_addr_o*
  qsc_req_o qsc_streams_o* qsc_tables_o mem_ready_o mce_o stream_fence_o* job_retry_o* irq_o
  rom_req_o* logic_ready_o lbist_err_o eng_fence_o
}]

set_port_budget input $system_inputs $system_in_max $system_in_min
set_port_budget output $system_outputs $system_out_max $system_out_min

# controller ports of a collar laid out alone
# They meet registers of the March engine, transparent tester and analyzer
# across the block, so each side keeps 40% of the cycle for its own logic and
# the wiring to the collars.
set unit_in_max [expr {0.40 * $clk_period}]
set unit_in_min [expr {0.05 * $clk_period}]
set unit_out_max [expr {0.40 * $clk_period}]
set unit_out_min 0

set unit_inputs [get_ports -quiet {
  mode_i* remap_i* op_i* cmp_mask_i* clr_i cap_load_i
  tt_start_i tt_addr_i* tt_last_i* tt_stop_i
}]
set unit_outputs [get_ports -quiet {
  rec_o* cap_o* fail_flag_o fail_cnt_o* proto_err_o
  tt_idle_o tt_in_word_o tt_done_o tt_skip_o tt_fail_o tt_rec_o*
}]

set_port_budget input $unit_inputs $unit_in_max $unit_in_min
set_port_budget output $unit_outputs $unit_out_max $unit_out_min

# engine segment ports of the logic BIST
# The scan-in bits and the scan enable fan out to every chain head and every
# scan cell of a segment, and the clock enables reach the segment's clock gates,
# whose latch closes at the rising edge. Each is launched by a flop with no
# logic after it, so the engine keeps 70% of the cycle for its buffer trees.
# Isolation, X-bounding, test mode and the segment resets change only between
# the phases of a test, with at least two quiet cycles around them, and get the
# same budget.
set segment_out_max [expr {0.70 * $clk_period}]
set segment_out_min 0
set segment_outputs [get_ports -quiet {
  scan_in_o* seg_se_o* seg_clk_en_o* seg_test_o* seg_xb_o* seg_iso_o* seg_rst_no*
}]
set_port_budget output $segment_outputs $segment_out_max $segment_out_min

# A scan-out bit leaves the last cell of its chain on the segment's gated
# clock, which the clock gate and the segment's own tree delay beyond the
# block's clock, and then crosses the segment to the block. Here it passes only
# the segment select before the scan-out register, so the engine gets 60% of
# the cycle.
set scan_in_max [expr {0.60 * $clk_period}]
set scan_in_min [expr {0.05 * $clk_period}]
set_port_budget input [get_ports -quiet scan_out_i*] $scan_in_max $scan_in_min

# TAP ports
# TMS, TDI and TRST change on the falling edge of TCK upstream and are sampled
# on the rising edge, and every figure counts from that falling edge. A memory
# BIST or logic BIST TAP takes its inputs as settled at 30% of the period and
# drives tdo_o by 10%. A hub takes TMS and TRST at 25%, to forward TMS by the
# TAPs' 30%, and TDI at 30%, as only its own register reads it. Its tdo_o ends
# its chain and is due at 20%. TDO changes no earlier than its launch, half a
# period after the rising edge that samples it, so its minimum delay is 0.
if {$has_tap} {
  set tck_half [expr {0.50 * $tck_period}]
  if {$has_hub} {
    set tms_in_max [expr {0.25 * $tck_period}]
    set tdi_in_max [expr {0.30 * $tck_period}]
    set tdo_due [expr {0.20 * $tck_period}]
  } else {
    set tms_in_max [expr {0.30 * $tck_period}]
    set tdi_in_max $tms_in_max
    set tdo_due [expr {0.10 * $tck_period}]
  }
  set tap_in_min [expr {0.02 * $tck_period}]
  set tdo_out_max [expr {$tck_half - $tdo_due}]
  set tdo_out_min 0
  set tdo_oe_max [expr {0.20 * $tck_period}]
  set tdo_oe_min 0

  set_input_delay -max $tms_in_max -clock tck_i -clock_fall [get_ports {tms_i trst_ni}]
  set_input_delay -min $tap_in_min -clock tck_i -clock_fall [get_ports {tms_i trst_ni}]
  set_input_delay -max $tdi_in_max -clock tck_i -clock_fall [get_ports tdi_i]
  set_input_delay -min $tap_in_min -clock tck_i -clock_fall [get_ports tdi_i]
  set_output_delay -max $tdo_out_max -clock tck_i [get_ports tdo_o]
  set_output_delay -min $tdo_out_min -clock tck_i [get_ports tdo_o]
  set_output_delay -max $tdo_oe_max -clock tck_i [get_ports tdo_oe_o]
  set_output_delay -min $tdo_oe_min -clock tck_i [get_ports tdo_oe_o]
}

# hub engine bus, engine fuse ports and fuse array
# The engine bus and the engine fuse ports meet the memory BIST's APB slave
# and fuse port, whose system budget above leaves the hub the other half of
# the cycle. The fuse array gets the budget of the memory BIST's fuse box.
set hub_inputs [get_ports -quiet {
  eng_prdata_i* eng_pready_i* eng_pslverr_i*
  eng_fuse_req_i* eng_fuse_addr_i*
  fuse_rd_ack_i fuse_rd_data_i* fuse_rd_err_i fuse_pg_ack_i fuse_pg_err_i
}]
set hub_outputs [get_ports -quiet {
  eng_psel_o* eng_penable_o eng_pwrite_o eng_paddr_o* eng_pwdata_o* eng_pstrb_o* eng_pprot_o*
  eng_fuse_ack_o* eng_fuse_data_o* eng_fuse_err_o*
  fuse_rd_req_o fuse_rd_addr_o* fuse_pg_req_o fuse_pg_addr_o* fuse_pg_data_o*
  repair_ready_o hub_err_o
}]

set_port_budget input $hub_inputs $system_in_max $system_in_min
set_port_budget output $hub_outputs $system_out_max $system_out_min

# An engine's reset gates its fuse answer without a flop, so that no
# acknowledge reaches the engine in the cycle in which its reset is released.
# The reset controller drives eng_rst_ni straight from a flop, so it is due
# at 35% of the cycle and the gate gets the 15% left before the fuse port's
# output budget.
set engine_reset_max [expr {0.35 * $clk_period}]
set_port_budget input [get_ports -quiet eng_rst_ni*] $engine_reset_max $system_in_min

# hub link ports
# The scan path has no flop in the hub, so each hub's share of a leg lies
# between its own figures and those of the TAPs: 5% of the period from tms_i to
# port_tms_o (1 ns at 50 MHz) and 10% from port_tdo_i to port_tdi_o and tdo_o
# (2 ns). A child hub then meets its TAPs at the same figures as the root.
# A TCK register of the hub moves port_tms_o and port_trst_no by 25%, the TMS
# and TRST figure of a child hub. The forwarded TMS gets a maximum delay of its
# own, which counts from the falling edge and includes both port delays.
# trst_ni reaches port_trst_no only through the reset pins of TCK registers,
# which neither synthesis nor the layout's timer times, so its assertion is
# untimed, as it is asynchronous at every TAP anyway. Its release comes from a
# register and is held to 25%.
set hub_tdo_ports [get_ports -quiet port_tdo_i*]
if {$has_hub} {
  set port_tdo_max [expr {0.10 * $tck_period}]
  set port_tdo_min [expr {0.02 * $tck_period}]
  set link_launch_due [expr {0.25 * $tck_period}]
  set tms_forward [expr {0.05 * $tck_period}]
  set link_control_max [expr {$tck_half - $link_launch_due}]
  set link_out_min 0
  set link_control [get_ports {port_tms_o* port_trst_no*}]
  set link_data [get_ports port_tdi_o*]
  set ready_inputs [get_ports port_ready_i*]

  set_input_delay -max $port_tdo_max -clock tck_i -clock_fall $hub_tdo_ports
  set_input_delay -min $port_tdo_min -clock tck_i -clock_fall $hub_tdo_ports
  set_output_delay -max $tdo_out_max -clock tck_i $link_data
  set_output_delay -min $link_out_min -clock tck_i $link_data
  set_output_delay -max $link_control_max -clock tck_i $link_control
  set_output_delay -min $link_out_min -clock tck_i $link_control
  set_max_delay [expr {$tms_in_max + $tms_forward + $link_control_max}] \
    -from [get_ports tms_i] -to [get_ports port_tms_o*]

  # Power good is asynchronous to TCK. A low level clears the port's
  # synchronizer at once and a rise passes its two flops, so no path from it
  # is timed. It still gets delays, as every port does.
  set_input_delay -max $tms_in_max -clock tck_i -clock_fall $ready_inputs
  set_input_delay -min $tap_in_min -clock tck_i -clock_fall $ready_inputs
  set_false_path -from $ready_inputs
}

# static straps
# The straps are tied at the board and only sampled after reset release, so no path from them is timed.
set post_straps [get_ports -quiet {post_en_i post_budget_i* lbist_post_en_i}]
if {[llength $post_straps]} {
  set_false_path -from $post_straps
}
