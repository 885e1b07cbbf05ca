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
    output logic fuse_err_evt_o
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

  // remap register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remap_q <= '0;
    end else if (remap_we) begin
      remap_q[remap_idx] <= remap_wdata;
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
`endif

endmodule
