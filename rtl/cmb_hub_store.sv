module cmb_hub_store
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter int unsigned USERS = 4,
    parameter int unsigned USER_SERVE = 0,
    parameter type req_t = cmb_hub_store_req_t,
    parameter type rsp_t = cmb_hub_store_rsp_t,
    localparam int unsigned NWORD = MACROS * CFG.neng
) (
    input logic clk_i,
    input logic rst_ni,

    input  req_t [USERS-1:0] req_i,
    output logic [USERS-1:0] gnt_o,
    output rsp_t [USERS-1:0] rsp_o,

    output logic [NWORD-1:0] dirty_o,
    output logic [NWORD-1:0] held_o
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned USER_W = (USERS > 1) ? $clog2(USERS) : 1;
  localparam int unsigned RAM_ADDR_W = (NWORD > 1) ? $clog2(NWORD) : 1;

  // a user other than the server that has waited this long goes before the server; with
  // every other user waiting at once the last of them is still granted in its ninth cycle
  localparam int unsigned GRANT_BOUND = 9;
  localparam int unsigned URGENT_WAIT = GRANT_BOUND - (USERS - 1);
  localparam int unsigned WAIT_W = $clog2(URGENT_WAIT + 1);

  logic [USERS-1:0] valid;
  logic [USERS-1:0] urgent;
  logic [USERS-1:0] others;
  logic [USERS-1:0] gnt;
  logic [USER_W-1:0] sel;
  logic [USER_W-1:0] last_q;
  logic [USERS-1:0][WAIT_W-1:0] wait_q;

  // access in flight
  logic [USER_W-1:0] access_user_q;
  req_t access_req_q;

  logic [USERS-1:0][STORE_DATA_W-1:0] user_wdata;
  logic ram_req;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [STORE_DATA_W-1:0] ram_wdata;
  logic [STORE_DATA_W-1:0] ram_rdata;
  logic [DATA_W-1:0] old_word;
  logic old_perr;
  logic changed;

  // response
  logic rsp_valid_q;
  logic [USER_W-1:0] rsp_user_q;
  logic rsp_perr_q;
  logic [DATA_W-1:0] rsp_data_q;

  logic served_q;
  logic [STORE_ADDR_W-1:0] served_addr_q;
  logic served_perr_q;
  logic write_hit;
  logic [NWORD-1:0] dirty_q;
  logic [NWORD-1:0] held_q;

  function automatic logic [STORE_DATA_W-1:0] with_parity(logic [DATA_W-1:0] data);
    return {^data[31:16], ^data[15:0], data};
  endfunction

  // first set bit after the last grant, wrapping
  function automatic logic [USER_W-1:0] round_robin(logic [USERS-1:0] mask,
                                                    logic [USER_W-1:0] last);
    logic [USER_W-1:0] first;
    logic [USER_W-1:0] after;
    logic found;
    first = '0;
    after = '0;
    found = 1'b0;
    for (int u = USERS - 1; u >= 0; u--) begin
      if (mask[u]) begin
        first = USER_W'(u);
        if (u > int'(last)) begin
          after = USER_W'(u);
          found = 1'b1;
        end
      end
    end
    return found ? after : first;
  endfunction

  // arbitration
  always_comb begin
    for (int unsigned u = 0; u < USERS; u++) begin
      valid[u]  = req_i[u].valid;
      others[u] = req_i[u].valid && (u != USER_SERVE);
      urgent[u] = others[u] && (32'(wait_q[u]) >= URGENT_WAIT);
    end
  end

  always_comb begin
    sel = '0;
    gnt = '0;
    if (urgent != '0) begin
      sel = round_robin(urgent, last_q);
    end else if (valid[USER_SERVE]) begin
      sel = USER_W'(USER_SERVE);
    end else begin
      sel = round_robin(others, last_q);
    end
    if (valid != '0) begin
      gnt[sel] = 1'b1;
    end
  end

  assign gnt_o = gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      wait_q <= '0;
    end else begin
      if (valid != '0 && sel != USER_W'(USER_SERVE)) begin
        last_q <= sel;
      end
      for (int unsigned u = 0; u < USERS; u++) begin
        if (!others[u] || gnt[u]) begin
          wait_q[u] <= '0;
        end else if (32'(wait_q[u]) < URGENT_WAIT) begin
          wait_q[u] <= wait_q[u] + 1'b1;
        end
      end
    end
  end

  // ram with two parity bits a word; the parity of every user's data is formed ahead of the
  // grant, which a late server request decides
  always_comb begin
    for (int unsigned u = 0; u < USERS; u++) begin
      user_wdata[u] = with_parity(req_i[u].wdata);
    end
  end

  assign ram_req   = (valid != '0);
  assign ram_we    = req_i[sel].write;
  assign ram_addr  = RAM_ADDR_W'(req_i[sel].addr);
  assign ram_wdata = user_wdata[sel];

  cmb_hub_ram #(
      .DEPTH(NWORD),
      .WIDTH(STORE_DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_user_q <= '0;
      access_req_q  <= '0;
    end else begin
      access_req_q.valid <= ram_req;
      if (ram_req) begin
        access_user_q <= sel;
        access_req_q  <= req_i[sel];
      end
    end
  end

  // word before the access
  assign old_word = ram_rdata[DATA_W-1:0];
  assign old_perr = (ram_rdata[32] != ^ram_rdata[15:0]) || (ram_rdata[33] != ^ram_rdata[31:16]);
  assign changed  = !access_req_q.write || old_perr || (old_word != access_req_q.wdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_user_q  <= '0;
      rsp_perr_q  <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= access_req_q.valid;
      if (access_req_q.valid) begin
        rsp_user_q <= access_user_q;
        rsp_perr_q <= old_perr;
        rsp_data_q <= old_word;
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < USERS; u++) begin
      rsp_o[u]       = '0;
      rsp_o[u].valid = rsp_valid_q && (rsp_user_q == USER_W'(u));
      rsp_o[u].perr  = rsp_perr_q;
      rsp_o[u].rdata = rsp_data_q;
    end
  end

  // flags; a served word's HELD follows its answer a cycle later, so that a write granted
  // between the read and the answer marks the engine's copy as old
  assign write_hit = access_req_q.valid && access_req_q.write &&
      (access_req_q.addr == served_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q      <= 1'b0;
      served_addr_q <= '0;
      served_perr_q <= 1'b0;
      dirty_q       <= '0;
      held_q        <= '0;
    end else begin
      served_q <= access_req_q.valid && access_req_q.serve;
      if (access_req_q.valid && access_req_q.serve) begin
        served_addr_q <= access_req_q.addr;
        served_perr_q <= old_perr;
      end
      for (int unsigned w = 0; w < NWORD; w++) begin
        if (served_q && served_addr_q == STORE_ADDR_W'(w)) begin
          held_q[w] <= served_perr_q || write_hit;
        end
        if (access_req_q.valid && access_req_q.addr == STORE_ADDR_W'(w)) begin
          if (access_req_q.clr_dirty) begin
            dirty_q[w] <= 1'b0;
          end else if (access_req_q.set_dirty && changed) begin
            dirty_q[w] <= 1'b1;
          end
          if (access_req_q.clr_held) begin
            held_q[w] <= 1'b0;
          end else if (access_req_q.set_held) begin
            held_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  assign dirty_o = dirty_q;
  assign held_o  = held_q;

`ifndef SYNTHESIS
  logic [USERS-1:0][3:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned u = 0; u < USERS; u++) begin
        age_q[u] <= (valid[u] && !gnt[u]) ? age_q[u] + 1'b1 : '0;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // one grant a cycle, only to a requester, and never idle with a request
  assert property ($onehot0(gnt));
  assert property ((gnt & ~valid) == '0);
  assert property (valid != '0 |-> gnt != '0);

  for (genvar u = 0; u < USERS; u++) begin : g_user
    // valid is held until the grant
    assert property (valid[u] && !gnt[u] |=> valid[u]);
    assert property (valid[u] |-> 32'(req_i[u].addr) < NWORD);
    assert property (valid[u] |-> !(req_i[u].set_dirty && req_i[u].clr_dirty));
    assert property (valid[u] |-> !(req_i[u].set_held && req_i[u].clr_held));
    assert property (valid[u] && req_i[u].serve |-> !req_i[u].write);
    // the response comes exactly STORE_RSP_LAT cycles after the grant
    assert property (gnt[u] |-> ##STORE_RSP_LAT rsp_o[u].valid);
    assert property (rsp_o[u].valid |-> $past(gnt[u], STORE_RSP_LAT));
    if (u != USER_SERVE) begin : g_bound
      assert property (valid[u] |-> !req_i[u].serve);
      assert property (32'(age_q[u]) < GRANT_BOUND);
    end
  end
`endif

endmodule
