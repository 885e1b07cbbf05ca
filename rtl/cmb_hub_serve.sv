module cmb_hub_serve
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type store_req_t = cmb_hub_store_req_t,
    parameter type store_rsp_t = cmb_hub_store_rsp_t,
    localparam int unsigned NENG = CFG.neng
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            ready_i,
    input logic [NENG-1:0] eng_rst_ni,

    // engine fuse ports
    input  logic [NENG-1:0]                  fuse_req_i,
    input  logic [NENG-1:0][MACRO_IDX_W-1:0] fuse_addr_i,
    output logic [NENG-1:0]                  fuse_ack_o,
    output logic [NENG-1:0][           31:0] fuse_data_o,
    output logic [NENG-1:0]                  fuse_err_o,

    // store
    output store_req_t store_req_o,
    input  logic       store_gnt_i,
    input  store_rsp_t store_rsp_i,

    output logic parity_err_o
);

  localparam int unsigned ENG_W = (NENG > 1) ? $clog2(NENG) : 1;

  typedef struct packed {
    logic             valid;
    logic [ENG_W-1:0] eng;
    logic             cut;
  } slot_t;

  logic [NENG-1:0] in_range;
  logic [NENG-1:0] live;
  logic [NENG-1:0] busy;
  logic [NENG-1:0] cand;
  logic [NENG-1:0] bad_addr;
  logic [ENG_W-1:0] pick;
  logic [ENG_W-1:0] last_q;

  // request waiting for its grant, then two stages to the response
  slot_t hold_q;
  logic [STORE_ADDR_W-1:0] hold_addr_q;
  slot_t issue;
  logic [STORE_ADDR_W-1:0] issue_addr;
  logic [NENG-1:0][STORE_ADDR_W-1:0] eng_word;
  slot_t access_q;
  slot_t read_q;
  logic [NENG-1:0] local_ack_q;

  logic answer;
  logic [NENG-1:0] answer_eng;

  function automatic logic [ENG_W-1:0] round_robin(logic [NENG-1:0] mask, logic [ENG_W-1:0] last);
    logic [ENG_W-1:0] first;
    logic [ENG_W-1:0] after;
    logic found;
    first = '0;
    after = '0;
    found = 1'b0;
    for (int e = NENG - 1; e >= 0; e--) begin
      if (mask[e]) begin
        first = ENG_W'(e);
        if (e > int'(last)) begin
          after = ENG_W'(e);
          found = 1'b1;
        end
      end
    end
    return found ? after : first;
  endfunction

  // engines taken now
  always_comb begin
    for (int unsigned e = 0; e < NENG; e++) begin
      in_range[e] = 32'(fuse_addr_i[e]) < MACROS;
      eng_word[e] = STORE_ADDR_W'(e * MACROS) + STORE_ADDR_W'(fuse_addr_i[e]);
      busy[e] = (hold_q.valid && 32'(hold_q.eng) == e) || (access_q.valid && 32'(access_q.eng) == e) ||
          (read_q.valid && 32'(read_q.eng) == e) || local_ack_q[e];
    end
  end

  assign live     = fuse_req_i & eng_rst_ni & ~busy & {NENG{ready_i}};
  assign cand     = live & in_range;
  assign bad_addr = live & ~in_range;
  assign pick     = round_robin(cand, last_q);

  // a held request goes first; a new pick is presented only in its cycle
  always_comb begin
    issue      = hold_q;
    issue_addr = hold_addr_q;
    if (!hold_q.valid) begin
      issue.valid = (cand != '0);
      issue.eng   = pick;
      issue.cut   = 1'b0;
      issue_addr  = eng_word[pick];
    end
    issue.cut = issue.cut || !eng_rst_ni[issue.eng] || !ready_i;
  end

  always_comb begin
    store_req_o       = '0;
    store_req_o.valid = issue.valid;
    store_req_o.serve = 1'b1;
    store_req_o.addr  = issue_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q      <= '0;
      hold_q      <= '0;
      hold_addr_q <= '0;
      access_q    <= '0;
      read_q      <= '0;
      local_ack_q <= '0;
    end else begin
      if (!hold_q.valid && cand != '0) begin
        last_q <= pick;
      end
      hold_q.valid <= issue.valid && !store_gnt_i;
      if (issue.valid && !store_gnt_i) begin
        hold_q.eng  <= issue.eng;
        hold_q.cut  <= issue.cut;
        hold_addr_q <= issue_addr;
      end
      access_q       <= issue;
      access_q.valid <= issue.valid && store_gnt_i;
      read_q         <= access_q;
      read_q.cut     <= access_q.cut || !eng_rst_ni[access_q.eng] || !ready_i;
      local_ack_q    <= bad_addr;
    end
  end

  // answers; an engine in reset in the cycle of its answer has dropped its request
  assign answer = read_q.valid && !read_q.cut && ready_i;

  always_comb begin
    for (int unsigned e = 0; e < NENG; e++) begin
      answer_eng[e]  = answer && (32'(read_q.eng) == e) && eng_rst_ni[e];
      fuse_ack_o[e]  = answer_eng[e] || (local_ack_q[e] && ready_i && eng_rst_ni[e]);
      fuse_err_o[e]  = fuse_ack_o[e] && (local_ack_q[e] || store_rsp_i.perr);
      fuse_data_o[e] = (answer_eng[e] && !store_rsp_i.perr) ? store_rsp_i.rdata : '0;
    end
  end

  assign parity_err_o = store_rsp_i.valid && store_rsp_i.perr;

`ifndef SYNTHESIS
  logic [NENG-1:0] taken_q;
  logic [NENG-1:0] cut_q;

  // engines with a request taken and not yet answered, and those cut by a reset since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      cut_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < NENG; e++) begin
        if (fuse_ack_o[e] || (read_q.valid && 32'(read_q.eng) == e)) begin
          taken_q[e] <= 1'b0;
          cut_q[e]   <= 1'b0;
        end else if ((issue.valid && store_gnt_i && 32'(issue.eng) == e) || bad_addr[e]) begin
          taken_q[e] <= 1'b1;
          cut_q[e]   <= !eng_rst_ni[e];
        end else if (taken_q[e] && !eng_rst_ni[e]) begin
          cut_q[e] <= 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (store_rsp_i.valid == read_q.valid);
  assert property (store_req_o.valid && !store_gnt_i |=> store_req_o.valid && $stable(
      store_req_o.addr
  ));

  for (genvar e = 0; e < NENG; e++) begin : g_eng
    // answers only a request, once, and never across a reset of its engine
    assert property (fuse_ack_o[e] |-> fuse_req_i[e] && ready_i && eng_rst_ni[e]);
    assert property (fuse_ack_o[e] |-> taken_q[e] && !cut_q[e]);
    assert property (fuse_ack_o[e] |=> !fuse_ack_o[e]);
    assert property (fuse_ack_o[e] && fuse_err_o[e] |-> fuse_data_o[e] == '0);
    assert property (fuse_ack_o[e] && !in_range[e] |-> fuse_err_o[e]);
    assert property (!ready_i && !taken_q[e] && !busy[e] |=> !fuse_ack_o[e]);
  end
`endif

endmodule
