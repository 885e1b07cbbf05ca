module cmb_hub_apb
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type ebus_req_t = cmb_hub_ebus_req_t,
    parameter type ebus_rsp_t = cmb_hub_ebus_rsp_t,
    localparam int unsigned NENG = CFG.neng,
    localparam int unsigned ENG_W = (NENG > 1) ? $clog2(NENG) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // requesters
    input  ebus_req_t pass_req_i,
    output ebus_rsp_t pass_rsp_o,
    input  ebus_req_t collect_req_i,
    output ebus_rsp_t collect_rsp_o,

    // engine resets
    input logic [NENG-1:0] eng_rst_ni,

    // apb master
    output logic [      NENG-1:0]       psel_o,
    output logic                        penable_o,
    output logic                        pwrite_o,
    output logic [ENG_ADDR_W-1:0]       paddr_o,
    output logic [          31:0]       pwdata_o,
    output logic [           3:0]       pstrb_o,
    output logic [           2:0]       pprot_o,
    input  logic [      NENG-1:0][31:0] prdata_i,
    input  logic [      NENG-1:0]       pready_i,
    input  logic [      NENG-1:0]       pslverr_i
);

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS,
    BUS_REFUSE
  } bus_state_e;

  bus_state_e            state_q;
  logic                  owner_pass_q;
  logic                  last_pass_q;
  logic       [NENG-1:0] sel_q;

  // transfer end
  // A requester shows its next request, or none, in the cycle of its done, so the bus can go
  // from one transfer's last access cycle straight into the next one's setup.
  logic                  eng_live;
  logic                  cut;
  logic                  done;
  logic                  err;
  logic       [    31:0] rdata;

  // the engine's signals are taken through the one-hot select, which is shallower than an index
  logic       [    31:0] sel_rdata;

  always_comb begin
    sel_rdata = '0;
    for (int e = 0; e < NENG; e++) begin
      if (sel_q[e]) sel_rdata = sel_rdata | prdata_i[e];
    end
  end

  assign eng_live = |(sel_q & eng_rst_ni);
  assign cut = (state_q == BUS_SETUP || state_q == BUS_ACCESS) && !eng_live;
  assign done = cut || state_q == BUS_REFUSE || (state_q == BUS_ACCESS && |(sel_q & pready_i));
  assign err = cut || state_q == BUS_REFUSE || |(sel_q & pslverr_i);
  assign rdata = cut ? '0 : sel_rdata;

  always_comb begin
    pass_rsp_o          = '0;
    collect_rsp_o       = '0;
    pass_rsp_o.done     = done && owner_pass_q;
    pass_rsp_o.err      = err;
    pass_rsp_o.rdata    = rdata;
    collect_rsp_o.done  = done && !owner_pass_q;
    collect_rsp_o.err   = err;
    collect_rsp_o.rdata = rdata;
  end

  // next transfer, turns between the two requesters
  // Engine checks and selects are decoded for both requesters and chosen after, which keeps the
  // pass-through's setup phase off a long path.
  logic                 bus_free;
  logic                 pick;
  logic                 pick_pass;
  ebus_req_t            next_req;
  logic                 pass_live;
  logic                 collect_live;
  logic                 next_live;
  logic      [NENG-1:0] pass_sel;
  logic      [NENG-1:0] collect_sel;
  logic      [NENG-1:0] next_sel;

  assign pass_live = 32'(pass_req_i.eng) < NENG && eng_rst_ni[pass_req_i.eng[ENG_W-1:0]];
  assign collect_live = 32'(collect_req_i.eng) < NENG && eng_rst_ni[collect_req_i.eng[ENG_W-1:0]];
  assign pass_sel = NENG'(1) << pass_req_i.eng;
  assign collect_sel = NENG'(1) << collect_req_i.eng;

  assign bus_free = state_q == BUS_IDLE || done;
  assign pick_pass = pass_req_i.valid && (!collect_req_i.valid || !last_pass_q);
  assign next_req = pick_pass ? pass_req_i : collect_req_i;
  assign next_live = pick_pass ? pass_live : collect_live;
  assign next_sel = pick_pass ? pass_sel : collect_sel;
  assign pick = bus_free && next_req.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= BUS_IDLE;
      owner_pass_q <= 1'b0;
      last_pass_q  <= 1'b0;
      sel_q        <= '0;
      penable_o    <= 1'b0;
      pwrite_o     <= 1'b0;
      paddr_o      <= '0;
      pwdata_o     <= '0;
      pstrb_o      <= '0;
      pprot_o      <= '0;
    end else begin
      if (pick) begin
        owner_pass_q <= pick_pass;
        last_pass_q  <= pick_pass;
        penable_o    <= 1'b0;
        pwrite_o     <= next_req.write;
        paddr_o      <= next_req.addr;
        pwdata_o     <= next_req.wdata;
        pstrb_o      <= next_req.strb;
        pprot_o      <= next_req.prot;
        // an engine in reset gets no transfer, only an error answer in the next cycle
        if (next_live) begin
          state_q <= BUS_SETUP;
          sel_q   <= next_sel;
        end else begin
          state_q <= BUS_REFUSE;
          sel_q   <= '0;
        end
      end else if (done) begin
        state_q   <= BUS_IDLE;
        sel_q     <= '0;
        penable_o <= 1'b0;
      end else if (state_q == BUS_SETUP) begin
        state_q   <= BUS_ACCESS;
        penable_o <= 1'b1;
      end
    end
  end

  assign psel_o = sel_q;

`ifndef SYNTHESIS
  // disable iff reads the reset as a synchronous input
  // verilator lint_off SYNCASYNCNET
  // one transfer at a time, never waiting on an engine in reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(psel_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_o |-> psel_o != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == BUS_ACCESS && !eng_live |-> done);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (psel_o & ~eng_rst_ni) != '0 |=> (psel_o & ~$past(
      eng_rst_ni
  )) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      psel_o != '0 && !penable_o && !done
  ) |-> penable_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick && next_live |=> psel_o == NENG'(1) << $past(
      next_req.eng
  ));

  // psel and the transfer stable until the engine answers
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_o != '0 && !done |=> $stable(
      {psel_o, pwrite_o, paddr_o, pwdata_o, pstrb_o, pprot_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_rsp_o.done && collect_rsp_o.done));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_rsp_o.done || collect_rsp_o.done |-> state_q != BUS_IDLE);

  // a waiting requester keeps its request until its done, in whose cycle it shows its next one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_req_i.valid && !pass_rsp_o.done |=>
                   pass_rsp_o.done || (pass_req_i.valid && $stable(
      pass_req_i
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   collect_req_i.valid && !collect_rsp_o.done |=>
                   collect_rsp_o.done || (collect_req_i.valid && $stable(
      collect_req_i
  )));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
