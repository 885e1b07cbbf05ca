module cmb_repair #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    output logic fuse_req_o,
    output logic [4:0] fuse_addr_o,
    input logic fuse_ack_i,
    input logic [31:0] fuse_data_i,
    input logic fuse_err_i,
    output cmb_pkg::cmb_remap_t [NM-1:0] remap_o,
    output logic busy_o,
    output logic done_o,
    output logic [NM-1:0] fuse_err_o,
    output logic fuse_err_evt_o,
    input cmb_pkg::cmb_ana_t [NM-1:0] ana_i,
    input cmb_pkg::cmb_remap_t [NM-1:0] proposal_i,
    input logic [NM-1:0] ana_we_i,
    input logic [NM-1:0] ana_seeded_i,
    input cmb_pkg::cmb_defect_t [NM-1:0] defect_i,
    output logic defect_we_o,
    output logic [cmb_pkg::MACRO_IDX_W-1:0] defect_macro_o,
    output cmb_pkg::cmb_defect_t defect_o,
    output cmb_pkg::cmb_remap_t [NM-1:0] pend_o,
    input cmb_pkg::cmb_fail_rec_t [NM-1:0] rec_i,
    output logic [NM-1:0] pending_o,
    input logic [NM-1:0] window_i,
    input logic [NM-1:0] tt_busy_i,
    input logic ana_busy_i,
    output logic rep_busy_o,
    output logic run_req_o,
    output cmb_pkg::cmb_run_req_t run_o,
    output logic [cmb_pkg::MAX_PWIDTH-1:0] run_cmp_mask_o,
    input logic run_ack_i,
    input logic run_done_i,
    output cmb_pkg::cmb_origin_t [NM-1:0] origin_o,
    output logic repair_evt_o,
    output logic [NM-1:0] unrepairable_o,
    input logic restore_we_i,
    input logic [cmb_pkg::MACRO_IDX_W-1:0] restore_idx_i,
    input cmb_pkg::cmb_remap_t restore_i
);

  import cmb_pkg::*;

  localparam int unsigned IDX_W = (NM > 1) ? $clog2(NM) : 1;
  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(NM - 1);

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_REQ,
    LOAD_GAP,
    LOAD_DONE
  } load_state_e;

  load_state_e load_state_q;
  logic [IDX_W-1:0] load_idx_q;

  logic check_valid_q;
  logic check_last_q;
  logic check_err_q;
  logic [IDX_W-1:0] check_idx_q;
  cmb_remap_t check_word_q;

  logic row0_keep;
  logic row1_keep;
  logic col_keep;
  logic word_dropped;
  cmb_remap_t accepted;

  logic remap_we;
  logic [IDX_W-1:0] remap_idx;
  cmb_remap_t remap_wdata;
  cmb_remap_t [NM-1:0] remap_q;
  logic [NM-1:0] fuse_err_q;
  logic fuse_err_evt_q;
  logic done_q;

  logic flow_busy;
  logic [IDX_W-1:0] flow_macro;
  logic flow_take;
  logic flow_drop;
  logic flow_apply;
  logic [NM-1:0] flow_unrepairable;
  logic flow_repaired;
  logic [NM-1:0] owned;
  logic [NM-1:0] restore_hit;
  cmb_remap_t restore_clean;
  logic [NM-1:0] flow_pending;

  cmb_remap_t [NM-1:0] pending_repair_q;
  logic [NM-1:0] pending_q;
  logic [NM-1:0] recheck_q;
  logic [NM-1:0] row0_field_q;
  logic [NM-1:0] row1_field_q;
  logic [NM-1:0] col_field_q;
  logic [NM-1:0] unrepairable_result;
  logic [NM-1:0] unrepairable_q;
  logic [NM-1:0] unrepairable_evt_q;
  logic repair_evt_q;
  cmb_remap_t [NM-1:0] pend_q;

  // invalid entries carry zero fields
  function automatic cmb_remap_t clean_fields(cmb_remap_t state);
    cmb_remap_t clean;
    clean = state;
    if (!state.row0_valid) clean.row0 = '0;
    if (!state.row1_valid) clean.row1 = '0;
    if (!state.col_valid) clean.col = '0;
    return clean;
  endfunction

  // entries of a new state that differ from the old one, as {col, row1, row0}
  function automatic logic [2:0] changed_entries(cmb_remap_t next, cmb_remap_t current);
    logic [2:0] changed;
    changed[0] = (next.row0_valid != current.row0_valid) ||
        (next.row0_valid && next.row0 != current.row0);
    changed[1] = (next.row1_valid != current.row1_valid) ||
        (next.row1_valid && next.row1 != current.row1);
    changed[2] = (next.col_valid != current.col_valid) ||
        (next.col_valid && next.col != current.col);
    return changed;
  endfunction

  // valid entries of a pending repair that the repair state does not hold yet
  function automatic cmb_remap_t pending_lines(cmb_remap_t pending, cmb_remap_t current);
    cmb_remap_t lines;
    logic [2:0] changed;
    changed = changed_entries(pending, current);
    lines = '0;
    if (pending.row0_valid && changed[0]) begin
      lines.row0_valid = 1'b1;
      lines.row0 = pending.row0;
    end
    if (pending.row1_valid && changed[1]) begin
      lines.row1_valid = 1'b1;
      lines.row1 = pending.row1;
    end
    if (pending.col_valid && changed[2]) begin
      lines.col_valid = 1'b1;
      lines.col = pending.col;
    end
    return lines;
  endfunction

  // fuse requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LOAD_IDLE;
      load_idx_q   <= '0;
    end else begin
      unique case (load_state_q)
        LOAD_IDLE: load_state_q <= LOAD_REQ;
        LOAD_REQ: begin
          if (fuse_ack_i) begin
            if (load_idx_q == LAST_IDX) begin
              load_state_q <= LOAD_DONE;
            end else begin
              load_state_q <= LOAD_GAP;
              load_idx_q   <= load_idx_q + 1'b1;
            end
          end
        end
        // drop the request for a cycle so a new word is never mistaken for the held one
        LOAD_GAP:  load_state_q <= LOAD_REQ;
        LOAD_DONE: ;
      endcase
    end
  end

  assign fuse_req_o = (load_state_q == LOAD_REQ);
  always_comb begin
    fuse_addr_o = '0;
    fuse_addr_o[IDX_W-1:0] = load_idx_q;
  end

  // word capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_last_q  <= 1'b0;
      check_err_q   <= 1'b0;
      check_idx_q   <= '0;
    end else begin
      check_valid_q <= fuse_req_o && fuse_ack_i;
      if (fuse_req_o && fuse_ack_i) begin
        check_last_q <= (load_idx_q == LAST_IDX);
        check_err_q  <= fuse_err_i;
        check_idx_q  <= load_idx_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fuse_req_o && fuse_ack_i) begin
      check_word_q <= cmb_remap_t'(fuse_data_i);
    end
  end

  // field checks
  always_comb begin
    int unsigned depth;
    int unsigned width;
    depth = macro_depth(CFG, 32'(check_idx_q));
    width = macro_width(CFG, 32'(check_idx_q));
    row0_keep = check_word_q.row0_valid && (32'(check_word_q.row0) < depth);
    row1_keep = check_word_q.row1_valid && (32'(check_word_q.row1) < depth) &&
        !(check_word_q.row0_valid && (check_word_q.row1 == check_word_q.row0));
    col_keep = check_word_q.col_valid && (32'(check_word_q.col) <= width);
    if (check_err_q) begin
      row0_keep = 1'b0;
      row1_keep = 1'b0;
      col_keep  = 1'b0;
    end

    word_dropped = check_err_q ||
        (check_word_q.row0_valid && !row0_keep) ||
        (check_word_q.row1_valid && !row1_keep) ||
        (check_word_q.col_valid && !col_keep);

    accepted = '0;
    accepted.row0_valid = row0_keep;
    accepted.row1_valid = row1_keep;
    accepted.col_valid = col_keep;
    if (row0_keep) accepted.row0 = check_word_q.row0;
    if (row1_keep) accepted.row1 = check_word_q.row1;
    if (col_keep) accepted.col = check_word_q.col;
  end

  // remap write port
  assign remap_we    = check_valid_q;
  assign remap_idx   = check_idx_q;
  assign remap_wdata = accepted;

  // repair flow
  // A macro is picked only once its collar has left transparent mode and the analyzer is idle.
  // The scheduler holds the repair runs until then, but an apply that needs no spare test comes
  // before any run, and the last pass over the macro may still be in its allocation.
  cmb_repair_flow #(
      .CFG(CFG)
  ) u_flow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (done_q),
      .pending_i       (flow_pending),
      .recheck_i       (recheck_q),
      .pending_repair_i(pending_repair_q),
      .remap_i         (remap_q),
      .window_i        (window_i & ~tt_busy_i & {NM{!ana_busy_i}}),
      .ana_i           (ana_i),
      .ana_we_i        (ana_we_i),
      .defect_i        (defect_i),
      .rec_i           (rec_i),
      .busy_o          (flow_busy),
      .macro_o         (flow_macro),
      .take_o          (flow_take),
      .drop_o          (flow_drop),
      .apply_o         (flow_apply),
      .unrepairable_o  (flow_unrepairable),
      .repaired_o      (flow_repaired),
      .defect_we_o     (defect_we_o),
      .defect_macro_o  (defect_macro_o),
      .defect_o        (defect_o),
      .run_req_o       (run_req_o),
      .run_o           (run_o),
      .run_cmp_mask_o  (run_cmp_mask_o),
      .run_ack_i       (run_ack_i),
      .run_done_i      (run_done_i)
  );

  always_comb begin
    restore_clean = clean_fields(restore_i);
    for (int unsigned m = 0; m < NM; m++) begin
      owned[m]       = flow_busy && (32'(flow_macro) == m);
      restore_hit[m] = restore_we_i && (32'(restore_idx_i) == m);
    end
  end

  // The register file takes a restore only while the flow is idle, but the write lands a cycle
  // later, when the flow may have just picked that macro. Hide the dropped repair from the flow at
  // once, so that it goes back to idle instead of carrying it out.
  assign flow_pending = pending_q & ~restore_hit;

  // repair state and entry origins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remap_q      <= '0;
      row0_field_q <= '0;
      row1_field_q <= '0;
      col_field_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        logic [2:0] changed;
        changed = '0;
        if (remap_we && (32'(remap_idx) == m)) begin
          remap_q[m] <= remap_wdata;
        end else if (restore_hit[m]) begin
          remap_q[m] <= restore_clean;
          changed = changed_entries(restore_clean, remap_q[m]);
        end else if (owned[m] && flow_apply) begin
          remap_q[m] <= pending_repair_q[m];
          changed = changed_entries(pending_repair_q[m], remap_q[m]);
        end
        if (changed[0]) row0_field_q[m] <= 1'b1;
        if (changed[1]) row1_field_q[m] <= 1'b1;
        if (changed[2]) col_field_q[m] <= 1'b1;
      end
    end
  end

  // pending repairs: the flow decides for its own macro, the analyzer's verdicts for the others
  // A seeded lane that ends unrepairable keeps the pending repair and marks it for a re-analysis,
  // because the seeded lines may be what left no solution.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= '0;
      pending_repair_q <= '0;
      recheck_q        <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (restore_hit[m]) begin
          pending_q[m] <= 1'b0;
          recheck_q[m] <= 1'b0;
        end else if (owned[m]) begin
          if (flow_take) begin
            pending_q[m]        <= 1'b1;
            pending_repair_q[m] <= clean_fields(proposal_i[m]);
          end else if (flow_drop || flow_apply || flow_unrepairable[m]) begin
            pending_q[m] <= 1'b0;
          end
          if (flow_take || flow_drop || flow_apply || flow_unrepairable[m]) begin
            recheck_q[m] <= 1'b0;
          end
        end else if (ana_we_i[m]) begin
          if (ana_i[m].verdict == VERDICT_REPAIR) begin
            pending_q[m]        <= 1'b1;
            pending_repair_q[m] <= clean_fields(proposal_i[m]);
            recheck_q[m]        <= 1'b0;
          end else if (ana_i[m].verdict == VERDICT_UNREPAIRABLE) begin
            if (ana_seeded_i[m]) begin
              recheck_q[m] <= pending_q[m];
            end else begin
              pending_q[m] <= 1'b0;
              recheck_q[m] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // unrepairable results
  // The flow decides for its own macro, so the ANA word of a repair run is no result of its own
  // and an outcome is counted once. Every other unrepairable word counts, not only a change of
  // the verdict, so that a fence cleared by software comes back. A seeded lane is left out,
  // because the seeded lines may be what leaves no solution.
  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      if (owned[m]) begin
        unrepairable_result[m] = flow_unrepairable[m];
      end else begin
        unrepairable_result[m] = ana_we_i[m] && !ana_seeded_i[m] &&
            ana_i[m].verdict == VERDICT_UNREPAIRABLE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrepairable_q     <= '0;
      unrepairable_evt_q <= '0;
      repair_evt_q       <= 1'b0;
    end else begin
      repair_evt_q       <= flow_apply;
      unrepairable_evt_q <= unrepairable_result;
      for (int unsigned m = 0; m < NM; m++) begin
        if (unrepairable_result[m]) begin
          unrepairable_q[m] <= 1'b1;
        end else if (owned[m] && flow_repaired) begin
          unrepairable_q[m] <= 1'b0;
        end
      end
    end
  end

  // lines for the analyzer's lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (pending_q[m] && !owned[m]) begin
          pend_q[m] <= pending_lines(pending_repair_q[m], remap_q[m]);
        end else begin
          pend_q[m] <= '0;
        end
      end
    end
  end

  // fuse errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fuse_err_q     <= '0;
      fuse_err_evt_q <= 1'b0;
    end else begin
      fuse_err_evt_q <= check_valid_q && word_dropped;
      if (check_valid_q && word_dropped) begin
        fuse_err_q[check_idx_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (check_valid_q && check_last_q) begin
      done_q <= 1'b1;
    end
  end

  assign remap_o        = remap_q;
  assign fuse_err_o     = fuse_err_q;
  assign fuse_err_evt_o = fuse_err_evt_q;
  assign done_o         = done_q;
  assign busy_o         = !done_q;

  assign pending_o      = pending_q;
  assign pend_o         = pend_q;
  assign rep_busy_o     = flow_busy;
  assign repair_evt_o   = repair_evt_q;
  assign unrepairable_o = unrepairable_evt_q;

  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      origin_o[m] = '{
          unrepairable: unrepairable_q[m],
          pending: pending_q[m],
          col_field: col_field_q[m],
          row1_field: row1_field_q[m],
          row0_field: row0_field_q[m]
      };
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  initial begin
    assert (NM >= 1 && NM <= MAX_MACROS)
    else $error("cmb_repair: macro count out of range");
  end

  a_req_held :
  assert property (fuse_req_o && !fuse_ack_i |=> fuse_req_o && $stable(fuse_addr_o));

  a_ack_only_when_requested :
  assert property (fuse_ack_i |-> fuse_req_o);

  a_one_outstanding :
  assert property (fuse_req_o && fuse_ack_i |=> !fuse_req_o);

  a_addr_in_range :
  assert property (fuse_req_o |-> 32'(fuse_addr_o) < NM);

  a_no_request_when_done :
  assert property (done_o |-> !fuse_req_o);

  a_done_stays :
  assert property (done_o |=> done_o);

  a_err_never_clears :
  assert property ((~fuse_err_o & $past(fuse_err_o)) == '0);

  a_evt_with_err :
  assert property (fuse_err_evt_o |-> fuse_err_o != '0);

  logic [NM-1:0] remap_writer;
  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      remap_writer[m] = (remap_we && 32'(remap_idx) == m) || restore_hit[m] ||
          (owned[m] && flow_apply);
    end
  end

  a_flow_after_load :
  assert property (rep_busy_o |-> done_o);

  a_no_restore_during_load :
  assert property (restore_we_i |-> done_o && 32'(restore_idx_i) < NM);

  a_no_restore_during_repair :
  assert property (restore_we_i |-> !$past(flow_busy));

  a_repair_evt_in_flow :
  assert property (repair_evt_o |-> $past(flow_busy));

  a_defect_of_flow_macro :
  assert property (defect_we_o |-> rep_busy_o && defect_macro_o == MACRO_IDX_W'(flow_macro));

  for (genvar m = 0; m < NM; m++) begin : g_macro_checks
    a_remap_writers :
    assert property (remap_q[m] != $past(remap_q[m]) |-> $past(remap_writer[m]));

    a_unrepairable_not_pending :
    assert property (unrepairable_o[m] |-> !pending_o[m] && origin_o[m].unrepairable);

    a_repair_run_no_result :
    assert property (owned[m] && !flow_unrepairable[m] |=> !unrepairable_o[m]);

    a_pend_only_when_pending :
    assert property (!pending_o[m] || owned[m] |=> pend_o[m] == '0);

    a_restore_drops_pending :
    assert property (restore_hit[m] |=> !pending_o[m]);

    a_seeded_keeps_pending :
    assert property (ana_we_i[m] && ana_seeded_i[m] && !owned[m] && !restore_hit[m] &&
                     ana_i[m].verdict == VERDICT_UNREPAIRABLE |=> $stable(pending_o[m]) &&
                     $stable(pending_repair_q[m]) && recheck_q[m] == pending_o[m]);

    a_recheck_only_when_pending :
    assert property (recheck_q[m] |-> pending_q[m]);
  end
`endif

endmodule
