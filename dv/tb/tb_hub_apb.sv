`timescale 1ns / 1ps

module tb_hub_apb;
  import cmb_hub_pkg::*;

  localparam cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT;
  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned TRANSFERS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cmb_hub_ebus_req_t                        pass_req;
  cmb_hub_ebus_rsp_t                        pass_rsp;
  cmb_hub_ebus_req_t                        collect_req;
  cmb_hub_ebus_rsp_t                        collect_rsp;
  logic              [      NENG-1:0]       eng_rst_n;
  logic              [      NENG-1:0]       psel;
  logic                                     penable;
  logic                                     pwrite;
  logic              [ENG_ADDR_W-1:0]       paddr;
  logic              [          31:0]       pwdata;
  logic              [           3:0]       pstrb;
  logic              [           2:0]       pprot;
  logic              [      NENG-1:0][31:0] prdata;
  logic              [      NENG-1:0]       pready;
  logic              [      NENG-1:0]       pslverr;

  cmb_hub_apb #(
      .CFG(CFG)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pass_req_i   (pass_req),
      .pass_rsp_o   (pass_rsp),
      .collect_req_i(collect_req),
      .collect_rsp_o(collect_rsp),
      .eng_rst_ni   (eng_rst_n),
      .psel_o       (psel),
      .penable_o    (penable),
      .pwrite_o     (pwrite),
      .paddr_o      (paddr),
      .pwdata_o     (pwdata),
      .pstrb_o      (pstrb),
      .pprot_o      (pprot),
      .prdata_i     (prdata),
      .pready_i     (pready),
      .pslverr_i    (pslverr)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("[%0t] FAIL %s", $time, what);
    end
  endfunction

  // engine slaves: random wait states, read data from the address, an error on address bit 2,
  // pready held low in reset
  int unsigned wait_left[NENG];
  int unsigned wait_max = 3;

  function automatic logic [31:0] engine_word(int e, logic [ENG_ADDR_W-1:0] addr);
    return {8'(e), 12'h5A5, addr};
  endfunction

  always_comb begin
    for (int e = 0; e < NENG; e++) begin
      pready[e]  = eng_rst_n[e] && psel[e] && penable && wait_left[e] == 0;
      pslverr[e] = pready[e] && paddr[2];
      prdata[e]  = pready[e] ? engine_word(e, paddr) : $urandom;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NENG; e++) begin
      if (psel[e] && !penable) wait_left[e] <= $urandom_range(wait_max);
      else if (psel[e] && penable && wait_left[e] != 0) wait_left[e] <= wait_left[e] - 1;
    end
  end

  function automatic cmb_hub_ebus_req_t random_req(bit pass);
    cmb_hub_ebus_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.write = pass ? 1'($urandom) : 1'b0;
    req.eng   = ENG_IDX_W'($urandom_range(NENG - 1));
    req.addr  = ENG_ADDR_W'($urandom) & 12'hFFC;
    req.wdata = pass ? $urandom : '0;
    req.strb  = pass ? 4'($urandom) : '0;
    req.prot  = pass ? 3'($urandom) : '0;
    return req;
  endfunction

  // requesters
  // The pass-through holds its request until its done. The collector shows its next read in the
  // cycle of its done, as the hub's collector does.
  cmb_hub_ebus_req_t pass_hold;
  cmb_hub_ebus_req_t collect_hold;
  cmb_hub_ebus_req_t collect_next;
  int unsigned       pass_idle;
  int unsigned       pass_issued;
  int unsigned       collect_issued;
  bit                more;

  assign more = pass_issued + collect_issued < TRANSFERS;

  always_comb begin
    pass_req    = pass_hold;
    collect_req = collect_hold;
    if (pass_rsp.done) pass_req.valid = 1'b0;
    if (collect_rsp.done) collect_req = more ? collect_next : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_hold    <= '0;
      collect_hold <= '0;
      collect_next <= random_req(1'b0);
      pass_idle    <= 0;
      pass_issued    <= 0;
      collect_issued <= 0;
    end else begin
      if (pass_rsp.done) begin
        pass_hold <= '0;
        pass_idle <= $urandom_range(6);
      end else if (!pass_hold.valid && pass_idle != 0) begin
        pass_idle <= pass_idle - 1;
      end else if (!pass_hold.valid && more) begin
        pass_hold   <= random_req(1'b1);
        pass_issued <= pass_issued + 1;
      end
      if (collect_rsp.done) begin
        collect_hold <= collect_req;
        collect_next <= random_req(1'b0);
        if (collect_req.valid) collect_issued <= collect_issued + 1;
      end else if (!collect_hold.valid && more && $urandom_range(7) == 0) begin
        collect_hold   <= random_req(1'b0);
        collect_issued <= collect_issued + 1;
      end
    end
  end

  // checks of the bus against the requests
  logic        [NENG-1:0] rst_q;
  logic        [NENG-1:0] cut_q;
  logic                   follow_q;
  int unsigned            pass_skipped;
  int unsigned            collect_skipped;
  int unsigned            done_count;
  int unsigned            cut_count;
  int unsigned            refuse_count;
  int unsigned            idle_gaps;
  int unsigned            stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rst_q           <= '1;
      cut_q           <= '0;
      follow_q        <= 1'b0;
      pass_skipped    <= 0;
      collect_skipped <= 0;
      done_count      <= 0;
      cut_count       <= 0;
      refuse_count    <= 0;
      idle_gaps       <= 0;
      stall           <= 0;
    end else begin
      check($onehot0(psel), "one select at a time");
      check(!penable || psel != '0, "penable only with a select");
      check((psel & cut_q) == '0, "select low in the cycle after a cut");

      // a transfer starts only from the owner's request, to an engine that was out of reset
      if (psel != '0 && !penable) begin
        cmb_hub_ebus_req_t owner;
        owner = dut.owner_pass_q ? pass_hold : collect_hold;
        check(owner.valid, "a transfer of a waiting request");
        check(psel == NENG'(1) << owner.eng, "select of the owner's engine");
        check(rst_q[owner.eng], "no transfer to an engine in reset");
        check(
            paddr == owner.addr && pwrite == owner.write && pwdata == owner.wdata &&
                  pstrb == owner.strb && pprot == owner.prot,
            "transfer fields of the owner");
      end

      // ends
      cut_q <= '0;
      check(!(pass_rsp.done && collect_rsp.done), "one end a cycle");
      if (pass_rsp.done || collect_rsp.done) begin
        cmb_hub_ebus_req_t owner;
        cmb_hub_ebus_rsp_t rsp;
        int                e;
        rsp   = pass_rsp.done ? pass_rsp : collect_rsp;
        owner = pass_rsp.done ? pass_hold : collect_hold;
        e     = int'(owner.eng);
        done_count <= done_count + 1;
        if (psel[e] && penable && pready[e]) begin
          check(rsp.err == pslverr[e], "engine error passed on");
          check(rsp.rdata == prdata[e], "engine data passed on");
        end else begin
          check(rsp.err, "an end without the engine's ready is an error");
          check(rsp.rdata == '0, "an error end reads zero");
          if (psel[e]) begin
            check(!eng_rst_n[e], "a cut only in a cycle of reset");
            cut_q[e]  <= 1'b1;
            cut_count <= cut_count + 1;
          end else begin
            check(!rst_q[e], "a refusal only for an engine in reset when taken");
            refuse_count <= refuse_count + 1;
          end
        end
      end

      // turns: neither requester waits through two transfers of the other
      if (dut.pick) begin
        if (dut.pick_pass) pass_skipped <= 0;
        else if (pass_req.valid) pass_skipped <= pass_skipped + 1;
        if (!dut.pick_pass) collect_skipped <= 0;
        else if (collect_req.valid) collect_skipped <= collect_skipped + 1;
      end
      check(pass_skipped < 2, "pass-through waits at most one collector transfer");
      check(collect_skipped < 2, "collector waits at most one pass-through transfer");

      // back to back: a collector read shown at its done, with the pass-through quiet and the
      // engine out of reset, is in its setup phase in the next cycle
      follow_q <= collect_rsp.done && collect_req.valid && !pass_req.valid &&
          eng_rst_n[collect_req.eng];
      if (follow_q && !(psel != '0 && !penable)) idle_gaps <= idle_gaps + 1;

      rst_q <= eng_rst_n;

      // the bus never waits for ever
      if ((pass_req.valid || collect_req.valid) && !(pass_rsp.done || collect_rsp.done))
        stall <= stall + 1;
      else stall <= 0;
      check(stall < 40, "bus stalled");
    end
  end

  // engine resets: short random pulses
  always_ff @(posedge clk) begin
    if (!rst_n) eng_rst_n <= '1;
    else
      for (int e = 0; e < NENG; e++) begin
        if ($urandom_range(99) == 0) eng_rst_n[e] <= ~eng_rst_n[e];
        else if (!eng_rst_n[e] && $urandom_range(3) == 0) eng_rst_n[e] <= 1'b1;
      end
  end

  // cycle trace on +trace
  bit trace;

  initial trace = $test$plusargs("trace");

  always_ff @(posedge clk) begin
    if (trace) begin
      $display(
          "%0t pass %b %h done %b  collect %b %h done %b  state %0d psel %b pen %b rst %b %h %h",
          $time, pass_req.valid, pass_req.addr, pass_rsp.done, collect_req.valid, collect_req.addr,
          collect_rsp.done, dut.state_q, psel, penable, eng_rst_n, pass_req, collect_req);
    end
  end

  initial begin
    for (int e = 0; e < NENG; e++) wait_left[e] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (!more);
    repeat (100) @(posedge clk);
    check(cut_count > 0, "some transfers were cut by an engine reset");
    check(refuse_count > 0, "some requests met an engine in reset");
    check(idle_gaps == 0, "no idle cycle between the collector's transfers");
    $display("tb_hub_apb: %0d ends, %0d cut, %0d refused, %0d idle gaps", done_count, cut_count,
             refuse_count, idle_gaps);
    if (errors == 0) $display("tb_hub_apb: %0d checks PASS", checks);
    else $display("tb_hub_apb: %0d of %0d checks FAILED", errors, checks);
    $finish;
  end

endmodule
