module cmb_bira_lane #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned STORE = CFG.fail_store,
    localparam int unsigned ROW_BITS = cmb_pkg::addr_width(cmb_pkg::max_depth(CFG))
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic load_i,
    input logic [1:0] load_row_valid_i,
    input logic [1:0][ROW_BITS-1:0] load_row_i,
    input logic load_col_valid_i,
    input logic [cmb_pkg::COL_W-1:0] load_col_i,
    input logic rec_valid_i,
    input logic rec_multi_i,
    input logic [ROW_BITS-1:0] rec_row_i,
    input logic [cmb_pkg::COL_W-1:0] rec_col_i,
    input logic [1:0] spare_row_valid_i,
    input logic [1:0][cmb_pkg::FUSE_ROW_W-1:0] spare_row_i,
    output logic fail_o,
    output logic overflow_o,
    output logic unrepairable_o,
    output logic [STORE-1:0] entry_valid_o,
    output logic [STORE-1:0][ROW_BITS-1:0] entry_row_o,
    output logic [STORE-1:0][cmb_pkg::COL_W-1:0] entry_col_o,
    output logic [1:0] must_row_valid_o,
    output logic [1:0][ROW_BITS-1:0] must_row_o,
    output logic must_col_valid_o,
    output logic [cmb_pkg::COL_W-1:0] must_col_o,
    output logic [1:0] spare_bad_o,
    output logic [1:0] spare_many_o,
    output logic [1:0][cmb_pkg::COL_W-1:0] spare_col_o
);

  import cmb_pkg::*;

  logic fail_q;
  logic overflow_q;
  logic unrepairable_q;
  logic [STORE-1:0] entry_valid_q;
  logic [STORE-1:0][ROW_BITS-1:0] entry_row_q;
  logic [STORE-1:0][COL_W-1:0] entry_col_q;
  logic [1:0] must_row_valid_q;
  logic [1:0][ROW_BITS-1:0] must_row_q;
  logic must_col_valid_q;
  logic [COL_W-1:0] must_col_q;
  logic [1:0] spare_bad_q;
  logic [1:0] spare_many_q;
  logic [1:0][COL_W-1:0] spare_col_q;

  logic [STORE-1:0] row_hit;
  logic [STORE-1:0] col_hit;
  logic [STORE-1:0] free_slot;
  logic same_hit;
  logic any_row_hit;
  logic two_in_col;
  logic must_row_hit;
  logic must_col_hit;
  logic store_full;

  logic absorbed;
  logic add_row;
  logic add_col;
  logic add_entry;
  logic [1:0] spare_hit;

  // compare against the store and the must-repair lines
  always_comb begin
    logic seen;
    logic taken;
    seen       = 1'b0;
    taken      = 1'b0;
    two_in_col = 1'b0;
    free_slot  = '0;
    for (int unsigned e = 0; e < STORE; e++) begin
      row_hit[e] = entry_valid_q[e] && (entry_row_q[e] == rec_row_i);
      col_hit[e] = entry_valid_q[e] && (entry_col_q[e] == rec_col_i);
      two_in_col = two_in_col || (seen && col_hit[e]);
      seen       = seen || col_hit[e];
      if (!entry_valid_q[e] && !taken) begin
        free_slot[e] = 1'b1;
        taken        = 1'b1;
      end
    end
    same_hit = |(row_hit & col_hit);
    any_row_hit = |row_hit;
    store_full = &entry_valid_q;
    must_row_hit = (must_row_valid_q[0] && (must_row_q[0] == rec_row_i)) ||
        (must_row_valid_q[1] && (must_row_q[1] == rec_row_i));
    must_col_hit = must_col_valid_q && (must_col_q == rec_col_i);
  end

  // a multi-bit fail leaves a second cell in the row, so it makes the row must-repair even inside
  // a must-repair column
  always_comb begin
    absorbed  = must_row_hit || (!rec_multi_i && (must_col_hit || same_hit));
    add_row   = rec_valid_i && !absorbed && (rec_multi_i || any_row_hit);
    add_col   = rec_valid_i && !absorbed && !add_row && two_in_col;
    add_entry = rec_valid_i && !absorbed && !add_row && !two_in_col;
  end

  // fails inside rows served by spare rows
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      spare_hit[k] = rec_valid_i && spare_row_valid_i[k] &&
          (spare_row_i[k] == FUSE_ROW_W'(rec_row_i));
    end
  end

  // store update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q           <= 1'b0;
      overflow_q       <= 1'b0;
      unrepairable_q   <= 1'b0;
      entry_valid_q    <= '0;
      must_row_valid_q <= '0;
      must_col_valid_q <= 1'b0;
      spare_bad_q      <= '0;
      spare_many_q     <= '0;
    end else if (clear_i) begin
      fail_q           <= 1'b0;
      overflow_q       <= 1'b0;
      unrepairable_q   <= 1'b0;
      entry_valid_q    <= '0;
      must_row_valid_q <= '0;
      must_col_valid_q <= 1'b0;
      spare_bad_q      <= '0;
      spare_many_q     <= '0;
    end else if (load_i) begin
      must_row_valid_q <= load_row_valid_i;
      must_col_valid_q <= load_col_valid_i;
    end else begin
      if (rec_valid_i) begin
        fail_q <= 1'b1;
      end

      if (add_row) begin
        entry_valid_q <= entry_valid_q & ~row_hit;
        if (!must_row_valid_q[0]) begin
          must_row_valid_q[0] <= 1'b1;
        end else if (!must_row_valid_q[1]) begin
          must_row_valid_q[1] <= 1'b1;
        end else begin
          unrepairable_q <= 1'b1;
          overflow_q     <= 1'b1;
        end
      end

      if (add_col) begin
        entry_valid_q <= entry_valid_q & ~col_hit;
        if (!must_col_valid_q) begin
          must_col_valid_q <= 1'b1;
        end else begin
          unrepairable_q <= 1'b1;
          overflow_q     <= 1'b1;
        end
      end

      if (add_entry) begin
        if (store_full) begin
          overflow_q <= 1'b1;
        end else begin
          entry_valid_q <= entry_valid_q | free_slot;
        end
      end

      for (int unsigned k = 0; k < 2; k++) begin
        if (spare_hit[k]) begin
          spare_bad_q[k] <= 1'b1;
          if (rec_multi_i || (spare_bad_q[k] && (spare_col_q[k] != rec_col_i))) begin
            spare_many_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // stored values
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      must_row_q <= load_row_i;
      must_col_q <= load_col_i;
    end
    for (int unsigned e = 0; e < STORE; e++) begin
      if (add_entry && free_slot[e]) begin
        entry_row_q[e] <= rec_row_i;
        entry_col_q[e] <= rec_col_i;
      end
    end
    if (add_row && !load_i) begin
      if (!must_row_valid_q[0]) begin
        must_row_q[0] <= rec_row_i;
      end else if (!must_row_valid_q[1]) begin
        must_row_q[1] <= rec_row_i;
      end
    end
    if (add_col && !must_col_valid_q && !load_i) begin
      must_col_q <= rec_col_i;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (spare_hit[k] && !spare_bad_q[k]) begin
        spare_col_q[k] <= rec_col_i;
      end
    end
  end

  assign fail_o           = fail_q;
  assign overflow_o       = overflow_q;
  assign unrepairable_o   = unrepairable_q;
  assign entry_valid_o    = entry_valid_q;
  assign entry_row_o      = entry_row_q;
  assign entry_col_o      = entry_col_q;
  assign must_row_valid_o = must_row_valid_q;
  assign must_row_o       = must_row_q;
  assign must_col_valid_o = must_col_valid_q;
  assign must_col_o       = must_col_q;

  assign spare_bad_o      = spare_bad_q;
  assign spare_many_o     = spare_many_q;
  assign spare_col_o      = spare_col_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_no_record_at_clear :
  assert property (clear_i |-> !rec_valid_i);

  a_no_record_at_load :
  assert property (load_i |-> !rec_valid_i && !clear_i);

  a_one_action :
  assert property ($onehot0({add_row, add_col, add_entry}));

  a_rows_distinct :
  assert property (&must_row_valid_q |-> must_row_q[0] != must_row_q[1]);

  a_row_order :
  assert property (must_row_valid_q[1] |-> must_row_valid_q[0]);

  // loaded lines stand without a fail
  a_fail_flag :
  assert property (entry_valid_q != '0 |-> fail_q);

  for (genvar e = 0; e < STORE; e++) begin : g_entry_checks
    for (genvar k = 0; k < 2; k++) begin : g_must
      a_not_in_must_row :
      assert property (entry_valid_q[e] && must_row_valid_q[k] |-> entry_row_q[e] != must_row_q[k]);
    end

    a_not_in_must_col :
    assert property (entry_valid_q[e] && must_col_valid_q |-> entry_col_q[e] != must_col_q);

    for (genvar f = e + 1; f < STORE; f++) begin : g_pair
      a_one_entry_per_row :
      assert property (entry_valid_q[e] && entry_valid_q[f] |-> entry_row_q[e] != entry_row_q[f]);
    end
  end
`endif

endmodule
