module cmb_ecc #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [NM-1:0]        ce_i,
    input  logic [NM-1:0]        ue_i,
    input  logic [       7:0]    thresh_i,
    input  logic                 lock_i,
    input  logic [NM-1:0]        hold_i,
    input  logic                 mem_ready_i,
    input  logic                 tt_sweep_i,
    input  logic                 tt_target_pending_i,
    input  logic                 sw_target_go_i,
    input  logic                 tt_active_i,
    input  logic [       4:0]    tt_macro_i,
    input  logic                 tt_pass_evt_i,
    input  logic                 run_start_i,
    input  logic                 run_end_i,
    input  logic [NM-1:0]        run_mask_i,
    output logic [NM-1:0][  7:0] cnt_o,
    output logic                 evt_o,
    output logic                 target_go_o,
    output logic [       4:0]    target_o,
    output logic                 table_due_o
);

  import cmb_pkg::*;

  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned HIDX_W = (NH > 1) ? $clog2(NH) : 1;
  localparam int unsigned PADDED = 1 << HIDX_W;
  localparam logic [7:0] CNT_MAX = 8'hFF;
  localparam logic [NM-1:0] TABLE_MASK = {NM{1'b1}} << NH;

  logic [NM-1:0][7:0] cnt_q;
  logic [NM-1:0] trig_q;
  logic [NM-1:0] serve_q;
  logic evt_q;
  logic cand_valid_q;
  logic [HIDX_W-1:0] cand_q;
  logic [HIDX_W-1:0] last_q;
  logic table_due_q;

  logic [NM-1:0][7:0] cnt_next;
  logic [NM-1:0] hit;
  logic [NM-1:0] event_any;
  logic [NM-1:0] passed;
  logic [NM-1:0] clear;
  logic [NM-1:0] eligible;
  logic [PADDED-1:0] eligible_hist;
  logic [PADDED-1:0] trig_hist;
  logic [PADDED-1:0] hold_hist;
  logic [HIDX_W-1:0] pick;
  logic pick_found;
  logic cand_held;
  logic on_triggered;
  logic target_go;

  // counts and threshold crossings, also for a threshold lowered below a live count
  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      cnt_next[m] = (cnt_q[m] == CNT_MAX) ? CNT_MAX : cnt_q[m] + 8'd1;
      hit[m]      = ce_i[m] && (thresh_i != '0) && (cnt_next[m] >= thresh_i);
    end
  end

  assign event_any = hit | ue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
      evt_q <= 1'b0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (hit[m]) begin
          cnt_q[m] <= '0;
        end else if (ce_i[m]) begin
          cnt_q[m] <= cnt_next[m];
        end
      end
      evt_q <= |event_any;
    end
  end

  // a history trigger clears when a pass over its macro ends
  always_comb begin
    passed = '0;
    for (int unsigned m = 0; m < NH; m++) begin
      passed[m] = tt_pass_evt_i && (32'(tt_macro_i) == m);
    end
  end

  // a table test serves the triggers that stood at its launch
  assign clear = passed | (run_end_i ? serve_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q  <= '0;
      serve_q <= '0;
    end else begin
      trig_q <= (trig_q & ~clear) | event_any;
      if (run_start_i) begin
        serve_q <= trig_q & run_mask_i & TABLE_MASK & ~event_any;
      end else begin
        serve_q <= serve_q & ~event_any;
      end
    end
  end

  assign eligible = trig_q & ~hold_i & {NM{!lock_i}};

  always_comb begin
    eligible_hist = '0;
    trig_hist     = '0;
    hold_hist     = '0;
    on_triggered  = 1'b0;
    for (int unsigned m = 0; m < NH; m++) begin
      eligible_hist[m] = eligible[m];
      trig_hist[m]     = trig_q[m];
      hold_hist[m]     = hold_i[m];
      if (32'(tt_macro_i) == m && trig_q[m]) begin
        on_triggered = tt_active_i;
      end
    end
  end

  // next triggered history macro after the last served: the lowest one above
  // the last, else the lowest of all, each found by isolating the lowest set bit
  always_comb begin
    logic [PADDED-1:0] above;
    logic [PADDED-1:0] upper;
    logic [PADDED-1:0] lowest;
    for (int unsigned k = 0; k < PADDED; k++) begin
      above[k] = k > 32'(last_q);
    end
    upper = eligible_hist & above;
    if (upper != '0) begin
      lowest = upper & (~upper + PADDED'(1));
    end else begin
      lowest = eligible_hist & (~eligible_hist + PADDED'(1));
    end
    pick = '0;
    for (int unsigned k = 0; k < PADDED; k++) begin
      if (lowest[k]) begin
        pick = pick | HIDX_W'(k);
      end
    end
    pick_found = eligible_hist != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
      last_q       <= HIDX_W'(NH - 1);
      table_due_q  <= 1'b0;
    end else begin
      cand_valid_q <= pick_found && !target_go;
      cand_q       <= pick;
      if (target_go) begin
        last_q <= cand_q;
      end
      table_due_q <= (eligible & TABLE_MASK) != '0;
    end
  end

  // the pick is a cycle old, so a hold that rose since stops it here
  assign cand_held = hold_hist[cand_q] || !trig_hist[cand_q];
  assign target_go = cand_valid_q && !cand_held && !lock_i && tt_sweep_i && mem_ready_i &&
      !tt_target_pending_i && !sw_target_go_i && !on_triggered;

  assign cnt_o       = cnt_q;
  assign evt_o       = evt_q;
  assign target_go_o = target_go;
  assign target_o    = 5'(cand_q);
  assign table_due_o = table_due_q && !lock_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_target_history :
  assert property (target_go_o |-> int'(target_o) < int'(NH) && trig_hist[cand_q]);

  a_target_not_held :
  assert property (target_go_o |-> !lock_i && !hold_hist[cand_q]);

  a_target_waits :
  assert property (target_go_o |-> !sw_target_go_i && !tt_target_pending_i && !on_triggered);

  a_target_one_cycle :
  assert property (target_go_o |=> !target_go_o);

  a_count_saturates :
  assert property (cnt_q[0] == CNT_MAX && ce_i[0] && !hit[0] |=> cnt_q[0] == CNT_MAX);

  a_count_below_threshold :
  assert property ((thresh_i != '0 && cnt_q[0] < thresh_i) ##1 $stable(thresh_i) |->
                   cnt_q[0] < thresh_i);

  a_serve_tables :
  assert property ((serve_q & ~TABLE_MASK) == '0);
`endif

endmodule
