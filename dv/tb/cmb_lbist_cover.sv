// The points follow the list of cover points of the verification plan, one
// label number per item. They read the testbench's flags and marks only, so
// they hold for a netlist as well. A mark number is the place of its name in
// MARKS of the case builder.
module cmb_lbist_cover;

  logic clk;

  assign clk = tb_lbist_top.clk;

  // 1: every outcome from every origin
  c01_post_pass :
  cover property (@(negedge clk) tb_lbist_top.marks[0]);
  c01_post_fail :
  cover property (@(negedge clk) tb_lbist_top.marks[1]);
  c01_post_not_run :
  cover property (@(negedge clk) tb_lbist_top.marks[2]);
  c01_slice_pass :
  cover property (@(negedge clk) tb_lbist_top.marks[3]);
  c01_slice_fail :
  cover property (@(negedge clk) tb_lbist_top.marks[4]);
  c01_slice_not_run :
  cover property (@(negedge clk) tb_lbist_top.marks[5]);
  c01_run_pass :
  cover property (@(negedge clk) tb_lbist_top.marks[7]);
  c01_run_fail :
  cover property (@(negedge clk) tb_lbist_top.marks[8]);
  c01_run_not_run :
  cover property (@(negedge clk) tb_lbist_top.marks[9]);
  c01_slice_deferred :
  cover property (@(negedge clk) tb_lbist_top.marks[6]);
  c01_run_aborted :
  cover property (@(negedge clk) tb_lbist_top.marks[10]);
  c01_run_deferred :
  cover property (@(negedge clk) tb_lbist_top.marks[11]);

  // 2: dividers with one and two capture pulses, gaps of 1 and 7
  c02_div1_captures1 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[0][0]);
  c02_div1_captures2 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[0][1]);
  c02_div2_captures1 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[1][0]);
  c02_div2_captures2 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[1][1]);
  c02_div4_captures1 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[2][0]);
  c02_div4_captures2 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[2][1]);
  c02_div8_captures1 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[3][0]);
  c02_div8_captures2 :
  cover property (@(negedge clk) tb_lbist_top.seen_div_caps[3][1]);
  c02_gap1 :
  cover property (@(negedge clk) tb_lbist_top.seen_gap[0]);
  c02_gap7 :
  cover property (@(negedge clk) tb_lbist_top.seen_gap[1]);

  // 3: fault kinds detected, a transition fault missed with one pulse
  c03_detected_cap_sa0 :
  cover property (@(negedge clk) tb_lbist_top.marks[12]);
  c03_detected_cap_sa1 :
  cover property (@(negedge clk) tb_lbist_top.marks[13]);
  c03_detected_cap_str :
  cover property (@(negedge clk) tb_lbist_top.marks[14]);
  c03_detected_cap_stf :
  cover property (@(negedge clk) tb_lbist_top.marks[15]);
  c03_detected_scan_sa0 :
  cover property (@(negedge clk) tb_lbist_top.marks[16]);
  c03_detected_scan_sa1 :
  cover property (@(negedge clk) tb_lbist_top.marks[17]);
  c03_transition_missed_one_pulse :
  cover property (@(negedge clk) tb_lbist_top.marks[18]);

  // 4: masks and the fold
  c04_mask_x_chain :
  cover property (@(negedge clk) tb_lbist_top.marks[19]);
  c04_mask_above_31 :
  cover property (@(negedge clk) tb_lbist_top.marks[20]);
  c04_fold :
  cover property (@(negedge clk) tb_lbist_top.marks[21]);

  // 5: chains of one cell
  c05_one_cell :
  cover property (@(negedge clk) tb_lbist_top.seen_one_cell);

  // 6: dump stalls at every divider, a window held for the reads
  c06_stall_div1 :
  cover property (@(negedge clk) tb_lbist_top.seen_stall[0]);
  c06_stall_div2 :
  cover property (@(negedge clk) tb_lbist_top.seen_stall[1]);
  c06_stall_div4 :
  cover property (@(negedge clk) tb_lbist_top.seen_stall[2]);
  c06_stall_div8 :
  cover property (@(negedge clk) tb_lbist_top.seen_stall[3]);
  c06_window_held :
  cover property (@(negedge clk) tb_lbist_top.seen_window_held);

  // 7: an abort at each step
  c07_abort_waiting :
  cover property (@(negedge clk) tb_lbist_top.marks[22]);
  c07_abort_fetching :
  cover property (@(negedge clk) tb_lbist_top.marks[23]);
  c07_abort_isolating :
  cover property (@(negedge clk) tb_lbist_top.marks[24]);
  c07_abort_load :
  cover property (@(negedge clk) tb_lbist_top.marks[25]);
  c07_abort_patterns :
  cover property (@(negedge clk) tb_lbist_top.marks[26]);
  c07_abort_stalled :
  cover property (@(negedge clk) tb_lbist_top.marks[27]);
  c07_abort_past_last :
  cover property (@(negedge clk) tb_lbist_top.marks[28]);

  // 8: quiesce outcomes
  c08_grant_used :
  cover property (@(negedge clk) tb_lbist_top.seen_grant_used);
  c08_given_back_live :
  cover property (@(negedge clk) tb_lbist_top.seen_given_back);
  c08_timeout :
  cover property (@(negedge clk) tb_lbist_top.seen_timeout);
  c08_late_grant_released :
  cover property (@(negedge clk) tb_lbist_top.seen_late_release);
  c08_ack_at_expiry :
  cover property (@(negedge clk) tb_lbist_top.seen_ack_at_expiry);

  // 9: eight deferrals in a row, and the next eight
  c09_defer_eight :
  cover property (@(negedge clk) tb_lbist_top.seen_defer_eight);
  c09_defer_restart :
  cover property (@(negedge clk) tb_lbist_top.seen_defer_sixteen);

  // 10: an error raised in the cycle its clear acts
  c10_raise_in_clear_cycle :
  cover property (@(negedge clk) tb_lbist_top.seen_err_clear_raise);

  // 11: rst_ni at each step, TRST at each TCK level of a scan
  c11_reset_post :
  cover property (@(negedge clk) tb_lbist_top.seen_reset_step[0]);
  c11_reset_isolating :
  cover property (@(negedge clk) tb_lbist_top.seen_reset_step[1]);
  c11_reset_load :
  cover property (@(negedge clk) tb_lbist_top.seen_reset_step[2]);
  c11_reset_capture :
  cover property (@(negedge clk) tb_lbist_top.seen_reset_step[3]);
  c11_reset_unload :
  cover property (@(negedge clk) tb_lbist_top.seen_reset_step[4]);
  c11_reset_reset_after_test :
  cover property (@(negedge clk) tb_lbist_top.seen_reset_step[5]);
  c11_trst_tck_low :
  cover property (@(negedge clk) tb_lbist_top.seen_trst_tck[0]);
  c11_trst_tck_high :
  cover property (@(negedge clk) tb_lbist_top.seen_trst_tck[1]);
  c11_trst_dump_read :
  cover property (@(negedge clk) tb_lbist_top.marks[29]);

endmodule

bind tb_lbist_top cmb_lbist_cover u_cover ();
