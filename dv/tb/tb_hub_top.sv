module tb_hub_top;

  timeunit 1ps; timeprecision 1ps;

  import cmb_hub_pkg::*;

`ifdef HUB_SMALL
  localparam cmb_hub_cfg_t CFG = HUB_CFG_SMALL;
`else
  localparam cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT;
`endif

  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild;
  localparam int unsigned NM = 24;
  localparam int unsigned NWORD = NM * NENG;
  localparam int unsigned FUSE_WORDS = CFG.fuse_words;
  localparam int unsigned FAW = $clog2(CFG.fuse_words);
  localparam int unsigned CLK_HALF_PS = 1042;
  localparam int unsigned NARGS = 8;
  localparam int unsigned MAX_SCAN = 1024;

  // clock and run bookkeeping
  logic clk;
  logic rst_n;
  longint cycle;
  longint max_cycles;
  longint release_at;
  longint ready_at;
  longint mark_at;
  int unsigned errors;
  int unsigned command_count;
  string test_name;
  string first_error;
  bit trace;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic tck;
  logic trst_n;
  logic trst_start;
  logic port_start;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;
  logic [NPORT-1:0] port_tms;
  logic [NPORT-1:0] port_tdi;
  logic [NPORT-1:0] port_tdo;
  logic [NPORT-1:0] port_trst_n;
  logic [NPORT-1:0] port_ready;

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic [NENG-1:0] eng_psel;
  logic eng_penable;
  logic eng_pwrite;
  logic [11:0] eng_paddr;
  logic [31:0] eng_pwdata;
  logic [3:0] eng_pstrb;
  logic [2:0] eng_pprot;
  logic [NENG-1:0][31:0] eng_prdata;
  logic [NENG-1:0] eng_pready;
  logic [NENG-1:0] eng_pslverr;
  logic [NENG-1:0] eng_rst_n;

  logic [NENG-1:0] eng_fuse_req;
  logic [NENG-1:0][4:0] eng_fuse_addr;
  logic [NENG-1:0] eng_fuse_ack;
  logic [NENG-1:0][31:0] eng_fuse_data;
  logic [NENG-1:0] eng_fuse_err;

  logic fuse_rd_req;
  logic [FAW-1:0] fuse_rd_addr;
  logic fuse_rd_ack;
  logic [31:0] fuse_rd_data;
  logic fuse_rd_err;
  logic fuse_pg_req;
  logic [FAW-1:0] fuse_pg_addr;
  logic [31:0] fuse_pg_data;
  logic fuse_pg_ack;
  logic fuse_pg_err;

  logic repair_ready;
  logic irq;
  logic hub_err;

  cmb_hub_top #(
      .CFG(CFG)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tck_i(tck),
      .trst_ni(trst_n || trst_start),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .tdo_oe_o(tdo_oe),
      .port_tms_o(port_tms),
      .port_tdi_o(port_tdi),
      .port_tdo_i(port_tdo),
      .port_trst_no(port_trst_n),
      .port_ready_i(port_ready),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .eng_psel_o(eng_psel),
      .eng_penable_o(eng_penable),
      .eng_pwrite_o(eng_pwrite),
      .eng_paddr_o(eng_paddr),
      .eng_pwdata_o(eng_pwdata),
      .eng_pstrb_o(eng_pstrb),
      .eng_pprot_o(eng_pprot),
      .eng_prdata_i(eng_prdata),
      .eng_pready_i(eng_pready),
      .eng_pslverr_i(eng_pslverr),
      .eng_rst_ni(eng_rst_n),
      .eng_fuse_req_i(eng_fuse_req),
      .eng_fuse_addr_i(eng_fuse_addr),
      .eng_fuse_ack_o(eng_fuse_ack),
      .eng_fuse_data_o(eng_fuse_data),
      .eng_fuse_err_o(eng_fuse_err),
      .fuse_rd_req_o(fuse_rd_req),
      .fuse_rd_addr_o(fuse_rd_addr),
      .fuse_rd_ack_i(fuse_rd_ack),
      .fuse_rd_data_i(fuse_rd_data),
      .fuse_rd_err_i(fuse_rd_err),
      .fuse_pg_req_o(fuse_pg_req),
      .fuse_pg_addr_o(fuse_pg_addr),
      .fuse_pg_data_o(fuse_pg_data),
      .fuse_pg_ack_i(fuse_pg_ack),
      .fuse_pg_err_i(fuse_pg_err),
      .repair_ready_o(repair_ready),
      .irq_o(irq),
      .hub_err_o(hub_err)
  );

  // host tap driver
  cmb_tap_driver #(
      .HALF_PERIOD_PS(10000)
  ) u_tap (
      .tck_o  (tck),
      .trst_no(trst_n),
      .tms_o  (tms),
      .tdi_o  (tdi),
      .tdo_i  (tdo)
  );

  // port TAPs: memory BIST, logic BIST and child hub IDCODEs, with the port
  // number in the version field
  logic [NPORT-1:0] port_parked;
  int unsigned port_errors[NPORT];
  int unsigned port_resets[NPORT];

`ifdef HUB_POST
  localparam int unsigned FIRST_TAP = 1;
  always @(posedge tck) begin
    port_errors[0] <= 0;
    port_resets[0] <= 0;
  end
`else
  localparam int unsigned FIRST_TAP = 0;
`endif

  for (genvar p = FIRST_TAP; p < NPORT; p++) begin : g_port
    localparam logic [31:0] BASE = p < NENG ? 32'h1CB0_0001 : p < 2 * NENG ? 32'h1CB1_0001 :
        32'h1CB2_0001;
    cmb_hub_tap_model #(
        .IR_LEN(4),
        .IDCODE(BASE | 32'(p) << 28)
    ) u_tap_model (
        .tck_i(tck),
        .trst_ni(port_trst_n[p] || port_start),
        .tms_i(port_tms[p]),
        .tdi_i(port_tdi[p]),
        .tdo_o(port_tdo[p]),
        .tdo_oe_o(),
        .parked_i(port_parked[p]),
        .state_o(),
        .ir_o(),
        .resets_o(port_resets[p]),
        .errors_o(port_errors[p])
    );
  end

  // fuse array
  cmb_hub_fuse_array #(
      .WORDS(FUSE_WORDS),
      .AW(FAW)
  ) u_fuse (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_i(fuse_rd_req),
      .rd_addr_i(fuse_rd_addr),
      .rd_ack_o(fuse_rd_ack),
      .rd_data_o(fuse_rd_data),
      .rd_err_o(fuse_rd_err),
      .pg_req_i(fuse_pg_req),
      .pg_addr_i(fuse_pg_addr),
      .pg_data_i(fuse_pg_data),
      .pg_ack_o(fuse_pg_ack),
      .pg_err_o(fuse_pg_err)
  );

  // engine models, driven by dispatch from the command stream
  typedef enum int {
    EOP_WAITS,
    EOP_REPAIR,
    EOP_ORIGIN,
    EOP_STATUS,
    EOP_READY,
    EOP_ERROR,
    EOP_LOAD_ON,
    EOP_GAP,
    EOP_CLEAR_ANSWERS,
    EOP_CLEAR_LOG,
    EOP_CHECK_GOT,
    EOP_CHECK_READS,
    EOP_CHECK_REPAIR,
    EOP_ASK,
    EOP_CHECK_ASK,
    EOP_CHECK_ASK_MEET
  } eng_op_e;

  event eng_event;
  eng_op_e eng_op;
  int unsigned eng_sel;
  logic [255:0] arg[NARGS];

  int unsigned eng_errors[NENG];
  int eng_worst[NENG];
  bit eng_loaded[NENG];
  int unsigned eng_reads[NENG];
  int unsigned eng_writes[NENG];
  int unsigned eng_slverrs[NENG];
  int eng_last_length[NENG];

  // a single request's answer, classified with the word's HELD bit over a sweep
  logic [31:0] ask_seen_data;
  bit ask_seen_err;
  bit ask_seen_got;
  int meet_last_class;
  bit [3:0] meet_classes;

`ifdef HUB_POST
  localparam int unsigned FIRST_MODEL = 1;
  logic post_ready;
  logic post_fuse_req;
  logic [4:0] post_fuse_addr;

  tb_hub_post_engine u_post (
      .clk_i(clk),
      .rst_ni(eng_rst_n[0]),
      .tck_i(tck),
      .trst_ni(port_trst_n[0] || port_start),
      .tms_i(port_tms[0]),
      .tdi_i(port_tdi[0]),
      .tdo_o(port_tdo[0]),
      .psel_i(eng_psel[0]),
      .penable_i(eng_penable),
      .pwrite_i(eng_pwrite),
      .paddr_i(eng_paddr),
      .pwdata_i(eng_pwdata),
      .pstrb_i(eng_pstrb),
      .prdata_o(eng_prdata[0]),
      .pready_o(eng_pready[0]),
      .pslverr_o(eng_pslverr[0]),
      .fuse_req_o(eng_fuse_req[0]),
      .fuse_addr_o(eng_fuse_addr[0]),
      .fuse_ack_i(eng_fuse_ack[0]),
      .fuse_data_i(eng_fuse_data[0]),
      .fuse_err_i(eng_fuse_err[0]),
      .mem_ready_o(post_ready)
  );

  always @(posedge clk) begin
    eng_errors[0] <= 0;
    eng_worst[0] <= -1;
    eng_loaded[0] <= post_ready === 1'b1;
    eng_reads[0] <= 0;
    eng_writes[0] <= 0;
    eng_slverrs[0] <= 0;
    eng_last_length[0] <= -1;
  end

  // fuse answers to the memory BIST: latency from the first cycle seen with the store ready
  int post_worst;
  longint post_seen;
  always @(posedge clk) begin
    if (eng_rst_n[0] !== 1'b1 || eng_fuse_req[0] !== 1'b1) begin
      post_seen <= -1;
    end else begin
      if (post_seen < 0 && repair_ready === 1'b1) post_seen <= cycle;
      if (eng_fuse_ack[0] === 1'b1) begin
        int latency;
        latency = int'(cycle - (post_seen < 0 ? cycle : post_seen)) + 1;
        if (latency > post_worst) post_worst = latency;
        post_seen <= -1;
      end
    end
  end
`else
  localparam int unsigned FIRST_MODEL = 0;
`endif

  for (genvar e = FIRST_MODEL; e < NENG; e++) begin : g_eng
    cmb_hub_eng_model #(
        .ENGINE(e),
        .NM(NM)
    ) u_eng (
        .clk_i(clk),
        .rst_ni(eng_rst_n[e]),
        .psel_i(eng_psel[e]),
        .penable_i(eng_penable),
        .pwrite_i(eng_pwrite),
        .paddr_i(eng_paddr),
        .pwdata_i(eng_pwdata),
        .pstrb_i(eng_pstrb),
        .prdata_o(eng_prdata[e]),
        .pready_o(eng_pready[e]),
        .pslverr_o(eng_pslverr[e]),
        .fuse_req_o(eng_fuse_req[e]),
        .fuse_addr_o(eng_fuse_addr[e]),
        .fuse_ack_i(eng_fuse_ack[e]),
        .fuse_data_i(eng_fuse_data[e]),
        .fuse_err_i(eng_fuse_err[e]),
        .ready_i(repair_ready)
    );

    always @(eng_event) begin
      if (eng_sel == e) begin
        case (eng_op)
          EOP_WAITS: u_eng.wait_states = int'(arg[1]);
          EOP_REPAIR: u_eng.repair[int'(arg[1])] = arg[2][31:0];
          EOP_ORIGIN: u_eng.origin[int'(arg[1])] = arg[2][31:0];
          EOP_STATUS: u_eng.status_extra = arg[1][31:0] & ~32'h4;
          EOP_READY: begin
            u_eng.auto_ready = arg[1] == 0;
            u_eng.mem_ready_set = arg[1] == 1;
          end
          EOP_ERROR: u_eng.set_error_addr(int'(arg[1]), arg[2][0]);
          EOP_LOAD_ON: u_eng.load_on = arg[1][0];
          EOP_GAP: u_eng.load_gap = int'(arg[1]);
          EOP_CLEAR_ANSWERS: u_eng.clear_answers();
          EOP_CLEAR_LOG: u_eng.clear_log();
          EOP_CHECK_GOT: begin
            if (!u_eng.got[int'(arg[1])]) begin
              fail($sformatf("engine %0d: no fuse answer for macro %0d", e, arg[1]));
            end else if (u_eng.got_data[int'(arg[1])] !== arg[2][31:0] ||
                         u_eng.got_err[int'(arg[1])] !== arg[3][0]) begin
              fail($sformatf("engine %0d macro %0d: fuse answer %h err %b, expected %h err %b", e,
                             arg[1], u_eng.got_data[int'(arg[1])], u_eng.got_err[int'(arg[1])],
                             arg[2][31:0], arg[3][0]));
            end
          end
          EOP_CHECK_READS: begin
            if (u_eng.reads_at(int'(arg[1])) != int'(arg[2])) begin
              fail($sformatf("engine %0d: %0d reads of %h, expected %0d", e,
                             u_eng.reads_at(int'(arg[1])), arg[1][11:0], arg[2]));
            end
          end
          EOP_CHECK_REPAIR: begin
            if (u_eng.repair[int'(arg[1])] !== arg[2][31:0]) begin
              fail($sformatf("engine %0d: REPAIR%0d is %h, expected %h", e, arg[1],
                             u_eng.repair[int'(arg[1])], arg[2][31:0]));
            end
          end
          EOP_ASK: u_eng.ask(int'(arg[1]), int'(arg[2]), arg[3][0], int'(arg[4]));
          EOP_CHECK_ASK: begin
            if (!u_eng.ask_got) begin
              fail($sformatf("engine %0d: no answer to its request for macro %0d", e,
                             u_eng.ask_macro));
            end else begin
              $display("%0d: engine %0d macro %0d answered %h err %b after %0d cycles", cycle, e,
                       u_eng.ask_macro, u_eng.ask_data, u_eng.ask_err, u_eng.ask_latency);
              if (u_eng.ask_data !== arg[1][31:0] || u_eng.ask_err !== arg[2][0]) begin
                fail($sformatf("engine %0d macro %0d: answer %h err %b, expected %h err %b", e,
                               u_eng.ask_macro, u_eng.ask_data, u_eng.ask_err, arg[1][31:0],
                               arg[2][0]));
              end
              if (u_eng.ask_latency > int'(arg[3])) begin
                fail($sformatf("engine %0d macro %0d: answer after %0d cycles, more than %0d", e,
                               u_eng.ask_macro, u_eng.ask_latency, arg[3]));
              end
            end
          end
          EOP_CHECK_ASK_MEET: begin
            ask_seen_data = u_eng.ask_data;
            ask_seen_err  = u_eng.ask_err;
            ask_seen_got  = u_eng.ask_got;
          end
          default: ;
        endcase
      end
    end

    always @(posedge clk) begin
      eng_errors[e] <= u_eng.errors();
      eng_worst[e] <= u_eng.worst_latency;
      eng_loaded[e] <= u_eng.loaded();
      eng_reads[e] <= u_eng.num_reads;
      eng_writes[e] <= u_eng.num_writes;
      eng_slverrs[e] <= u_eng.num_errors;
      eng_last_length[e] <= u_eng.last_length;
    end
  end

  // checks
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= 200) $display("ERROR %0t ps, cycle %0d, command %0d: %s", $time, cycle,
                                command_count, what);
  endfunction

  // every output known once rst_ni and trst_ni have been low
  bit armed;
  bit tck_armed;
  bit x_reported;
  bit tck_x_reported;

  // set by a case around a scan whose captured bits the specification leaves open
  bit path_open;

  always @(negedge rst_n) armed <= 1'b1;
  always @(negedge trst_start) tck_armed <= 1'b1;

  longint x_first;
  longint x_last;
  int unsigned x_cycles;

  always @(negedge clk) begin
    if (armed && $isunknown({prdata, pready, pslverr, eng_psel, eng_penable, eng_pwrite, eng_paddr,
                             eng_pwdata, eng_pstrb, eng_pprot, eng_fuse_ack, eng_fuse_data,
                             eng_fuse_err, fuse_rd_req, fuse_rd_addr, fuse_pg_req, fuse_pg_addr,
                             fuse_pg_data, repair_ready, irq, hub_err})) begin
      if (x_cycles == 0) x_first = cycle;
      x_last = cycle;
      x_cycles++;
      if (!x_reported) begin
        x_reported = 1'b1;
        fail($sformatf(
             "unknown output: prdata %h pready %b pslverr %b eng_psel %b penable %b pwrite %b paddr %h pwdata %h pstrb %h pprot %h ack %b data %h err %b rd %b %h pg %b %h %h ready %b irq %b hub_err %b",
             prdata, pready, pslverr, eng_psel, eng_penable, eng_pwrite, eng_paddr, eng_pwdata,
             eng_pstrb, eng_pprot, eng_fuse_ack, eng_fuse_data, eng_fuse_err, fuse_rd_req,
             fuse_rd_addr, fuse_pg_req, fuse_pg_addr, fuse_pg_data, repair_ready, irq, hub_err));
      end
    end
  end

  always @(negedge tck) begin
    if (tck_armed && !tck_x_reported &&
        $isunknown({path_open ? 1'b0 : tdo, tdo_oe, port_tms, path_open ? '0 : port_tdi,
                    port_trst_n})) begin
      tck_x_reported = 1'b1;
      fail($sformatf("unknown output on the TCK side: tdo %b tdo_oe %b tms %b tdi %b trst_n %b",
                     tdo, tdo_oe, port_tms, port_tdi, port_trst_n));
    end
  end

  // apb slave
  property p_pready_in_reset;
    @(negedge clk) rst_n === 1'b0 |-> pready === 1'b0;
  endproperty
  property p_response_known;
    @(negedge clk) disable iff (!armed) pready === 1'b1 |-> !$isunknown({pslverr, prdata});
  endproperty
  a_pready_in_reset :
  assert property (p_pready_in_reset)
  else fail("pready_o high while rst_ni is low");
  a_response_known :
  assert property (p_response_known)
  else fail("pslverr_o or prdata_o unknown with pready_o");

  // fuse array port and the engine fuse ports
  property p_fuse_one_request;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed) !(fuse_rd_req && fuse_pg_req);
  endproperty
  property p_fuse_quiet_in_reset;
    @(negedge clk) disable iff (!armed) rst_n === 1'b0 |-> !fuse_rd_req && !fuse_pg_req;
  endproperty
  a_fuse_one_request :
  assert property (p_fuse_one_request)
  else fail("fuse read and program requested together");
  a_fuse_quiet_in_reset :
  assert property (p_fuse_quiet_in_reset)
  else fail("fuse request while rst_ni is low");

  // An acknowledge may meet the first cycle of an engine reset, because a reset in
  // the acknowledge cycle itself does not drop the answer.
  for (genvar e = 0; e < NENG; e++) begin : g_serve_check
    logic taken_q;
    always @(negedge clk) taken_q <= eng_fuse_req[e] === 1'b1 && eng_rst_n[e] === 1'b1;

    property p_ack_on_request;
      @(negedge clk) disable iff (!armed)
          eng_fuse_ack[e] === 1'b1 |-> rst_n === 1'b1 && repair_ready === 1'b1 &&
          ((eng_fuse_req[e] === 1'b1 && eng_rst_n[e] === 1'b1) ||
           (eng_rst_n[e] === 1'b0 && taken_q));
    endproperty
    property p_error_data_zero;
      @(negedge clk) disable iff (!armed)
          (eng_fuse_ack[e] === 1'b1 && eng_fuse_err[e] === 1'b1) |-> eng_fuse_data[e] === '0;
    endproperty
    a_ack_on_request :
    assert property (p_ack_on_request)
    else fail($sformatf("engine %0d: fuse acknowledge without a request taken", e));
    a_error_data_zero :
    assert property (p_error_data_zero)
    else fail($sformatf("engine %0d: fuse answer with an error and data %h", e, eng_fuse_data[e]));
  end

  // engine bus: one transfer at a time, a setup phase, then access cycles until
  // pready or the selected engine's reset
  logic [NENG-1:0] bus_sel_q;
  logic bus_write_q;
  logic [11:0] bus_addr_q;
  logic [31:0] bus_wdata_q;
  logic [NENG-1:0] bus_rst_q;
  bit bus_done_q;
  bit bus_reported;

  function automatic void bus_fail(string what);
    if (!bus_reported) begin
      bus_reported = 1'b1;
      fail(what);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      if (armed && (eng_psel !== '0 || eng_penable !== 1'b0)) begin
        bus_fail($sformatf("engine bus psel %b penable %b while rst_ni is low", eng_psel,
                           eng_penable));
      end
      bus_sel_q <= '0;
      bus_done_q <= 1'b1;
    end else if (armed) begin
      if (!$onehot0(eng_psel)) bus_fail($sformatf("engine bus psel %b", eng_psel));
      if (eng_penable === 1'b1 && eng_psel == '0) bus_fail("engine bus penable without psel");
      if (bus_sel_q != '0 && (bus_sel_q & bus_rst_q) != '0) begin
        // read as the cut engine's select and penable low; a setup to another engine may follow
        if ((eng_psel & bus_sel_q) != '0 || eng_penable) begin
          bus_fail($sformatf("engine bus transfer to %b not ended in the cycle after its reset",
                             bus_sel_q));
        end
      end else if (bus_sel_q != '0 && !bus_done_q) begin
        if (eng_psel != bus_sel_q || eng_penable !== 1'b1 || eng_paddr !== bus_addr_q ||
            eng_pwrite !== bus_write_q || (bus_write_q && eng_pwdata !== bus_wdata_q)) begin
          bus_fail($sformatf("engine bus transfer to %b at %h changed before its end", bus_sel_q,
                             bus_addr_q));
        end
      end else if (eng_psel != '0 && eng_penable === 1'b1) begin
        bus_fail($sformatf("engine bus access phase to %b without a setup phase", eng_psel));
      end
      // the hub samples eng_rst_ni, so only a reset seen in the cycle before the setup counts
      if (eng_penable !== 1'b1 && (eng_psel & bus_rst_q & ~eng_rst_n) != '0) begin
        bus_fail($sformatf("engine bus transfer started to engine %b in reset", eng_psel));
      end
      bus_sel_q <= eng_psel;
      bus_write_q <= eng_pwrite;
      bus_addr_q <= eng_paddr;
      bus_wdata_q <= eng_pwdata;
      bus_done_q <= eng_psel == '0 || (eng_penable === 1'b1 && (eng_pready & eng_psel) != '0);
    end
    bus_rst_q <= ~eng_rst_n;
  end

  // Transfers placed at a cycle counted from a reference (the release of rst_ni or
  // the first access cycle of a transfer) and an output event learnt in an earlier
  // pass over the same stimulus. Offsets are written with PLACE_BIAS added.
  localparam longint PLACE_BIAS = 'h1000;
  longint access_at;
  longint place_ref;
  longint place_event;
  logic [31:0] kept[int];
  bit cond_flag;
  int unsigned cond_seen[2];

  // host apb master
  int last_access_cycles;
  int longest_access;
  logic [31:0] last_rdata;
  bit last_err;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Called 1 ps after a rising edge, so that the setup phase is the cycle that
  // edge began. Returns 1 ps after the edge that ends the access phase, the next
  // transfer's setup cycle if one follows at once.
  task automatic apb_transfer(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                              output logic [31:0] rdata, output bit err);
    int access;
    access_at = cycle + 1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? strb : '0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    access = 0;
    rdata = '0;
    err = 1'b1;
    forever begin
      @(negedge clk);
      access++;
      if (pready === 1'b1) begin
        rdata = prdata;
        err = pslverr;
        if (write && prdata !== '0) fail($sformatf("prdata_o %h on a write of %h", prdata, addr));
        break;
      end
      if (access > 4000) begin
        fail($sformatf("no pready_o within %0d cycles for %h", access, addr));
        break;
      end
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    last_access_cycles = access;
    if (access > longest_access) longest_access = access;
    last_rdata = rdata;
    last_err = err;
    if (trace) begin
      $display("%0d apb %s %h data %h err %b, %0d access cycles", cycle, write ? "write" : "read",
               addr, write ? wdata : rdata, err, access);
    end
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, bit expected);
    logic [31:0] unused;
    bit err;
    apb_transfer(1'b1, addr, data, strb, unused, err);
    if (err !== expected) begin
      fail($sformatf("write of %h to %h: pslverr %b, expected %b", data, addr, err, expected));
    end
  endtask

  // expected 2 takes either error bit
  task automatic apb_read(logic [15:0] addr, logic [31:0] value, logic [31:0] care,
                          logic [1:0] expected);
    logic [31:0] data;
    bit err;
    apb_transfer(1'b0, addr, '0, 4'h0, data, err);
    if (((data ^ value) & care) !== '0) begin
      fail($sformatf("read of %h: expected %h care %h seen %h", addr, value, care, data));
    end
    if (expected != 2 && err !== expected[0]) begin
      fail($sformatf("read of %h: pslverr %b, expected %b", addr, err, expected[0]));
    end
  endtask

  task automatic poll(logic [15:0] addr, logic [31:0] care, logic [31:0] value, longint limit);
    logic [31:0] data;
    bit err;
    longint start;
    start = cycle;
    forever begin
      apb_transfer(1'b0, addr, '0, 4'h0, data, err);
      if (err) begin
        fail($sformatf("poll of %h answered with pslverr", addr));
        return;
      end
      if ((data & care) === value) return;
      if (cycle - start > limit) begin
        fail($sformatf("poll of %h: %h & %h not %h within %0d cycles", addr, data, care, value,
                       limit));
        return;
      end
    end
  endtask

  // resets, all changed 1 ps after a rising edge
  task automatic hub_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    release_at = cycle;
    ready_at = -1;
  endtask

  always @(negedge clk) begin
    if (rst_n === 1'b1 && repair_ready === 1'b1 && ready_at < 0 && release_at >= 0) begin
      ready_at = cycle;
    end
  end

  task automatic engine_reset(logic [NENG-1:0] mask, int unsigned cycles);
    eng_rst_n = eng_rst_n & ~mask;
    repeat (cycles) @(posedge clk);
    #1;
    eng_rst_n = eng_rst_n | mask;
  endtask

  int unsigned bg_busy;

  task automatic reset_bg(int unsigned delay, int unsigned cycles);
    bg_busy++;
    fork
      begin
        repeat (delay) @(posedge clk);
        #1;
        hub_reset(cycles);
        bg_busy--;
      end
    join_none
  endtask

  task automatic engine_reset_bg(logic [NENG-1:0] mask, int unsigned delay, int unsigned cycles);
    bg_busy++;
    fork
      begin
        repeat (delay) @(posedge clk);
        #1;
        engine_reset(mask, cycles);
        bg_busy--;
      end
    join_none
  endtask

  // An APB transfer in the background, delay cycles after the host TAP leaves its
  // next shift, so that a sweep of delays walks it over the bridge access of that scan.
  logic [31:0] bg_rdata;
  bit bg_err;
  int bg_cycles;
  bit meet_seen;
  int unsigned meet_count;

  task automatic apb_after_shift(int unsigned delay, bit write, logic [15:0] addr,
                                 logic [31:0] data);
    bg_busy++;
    meet_seen = 1'b0;
    fork
      begin
        logic [31:0] rdata;
        bit err;
        @(negedge tdo_oe);
        repeat (delay) @(posedge clk);
        #1;
        apb_transfer(write, addr, data, 4'hF, rdata, err);
        bg_rdata = rdata;
        bg_err = err;
        bg_cycles = last_access_cycles;
        bg_busy--;
      end
    join_none
  endtask

  // a TRST pulse delay ps after the host TAP leaves its next shift
  int unsigned once_taken;

  task automatic trst_after_shift(int unsigned delay, int unsigned width);
    bg_busy++;
    fork
      begin
        @(negedge tdo_oe);
        #(delay);
        u_tap.pulse_trst(0, width);
        #(width);
        bg_busy--;
      end
    join_none
  endtask

  // The register file's own view of an APB and a bridge access in one cycle, taken
  // only to tell which case of a sweep placed the two together.
`ifndef HUB_NO_STORE_PATH
  always @(posedge clk) begin
    if (rst_n === 1'b1 && dut.u_regs.apb_access && dut.u_regs.bus_req_i.valid &&
        !dut.u_regs.tap_ack_q)
      meet_seen = 1'b1;
  end
`endif

  // an engine reset that falls in the cycle after the engine bus first shows addr
  // to that engine
  task automatic engine_reset_on(int unsigned e, logic [11:0] addr, int unsigned cycles,
                                 longint limit);
    bg_busy++;
    fork
      begin
        longint start;
        start = cycle;
        forever begin
          @(negedge clk);
          if (eng_psel[e] === 1'b1 && eng_paddr === addr) break;
          if (cycle - start > limit) begin
            fail($sformatf("engine %0d not addressed at %h within %0d cycles", e, addr, limit));
            break;
          end
        end
        @(posedge clk);
        #1;
        engine_reset(1 << e, cycles);
        bg_busy--;
      end
    join_none
  endtask

  // a hub reset after the n-th program acknowledge from now, delay cycles later
  task automatic reset_on_program(int unsigned count, int unsigned delay, int unsigned cycles,
                                  longint limit);
    bg_busy++;
    fork
      begin
        int unsigned seen;
        longint start;
        seen = 0;
        start = cycle;
        while (seen < count) begin
          @(negedge clk);
          if (fuse_pg_ack === 1'b1) seen++;
          if (cycle - start > limit) begin
            fail($sformatf("%0d program steps seen within %0d cycles, expected %0d", seen, limit,
                           count));
            break;
          end
        end
        repeat (delay + 1) @(posedge clk);
        #1;
        hub_reset(4);
        bg_busy--;
      end
    join_none
  endtask

  // outputs by code
  function automatic logic out_level(int code);
    case (code)
      0: return repair_ready;
      1: return irq;
      2: return hub_err;
      3: return fuse_pg_req;
      4: return fuse_rd_req;
      5: return |eng_psel;
      default: return 1'bx;
    endcase
  endfunction

  task automatic learn_edge(int code, logic value, longint limit);
    longint start;
    bit other;
    start = cycle;
    other = 1'b0;
    forever begin
      @(negedge clk);
      if (out_level(code) !== value) other = 1'b1;
      else if (other) break;
      if (cycle - start > limit) begin
        fail($sformatf("output %0d did not change to %b within %0d cycles", code, value, limit));
        align();
        return;
      end
    end
    place_event = cycle - place_ref;
    $display("%0d: output %0d is %b from cycle %0d of the reference", cycle, code, value,
             place_event);
    align();
  endtask

  // returns 1 ps after the edge that begins the setup cycle of a transfer whose
  // first access cycle is the target
  task automatic place_at(longint offset);
    longint target;
    target = place_ref + place_event + offset;
    if (cycle > target - 1) begin
      fail($sformatf("transfer at offset %0d of the event is %0d cycles late", offset,
                     cycle - target + 1));
      return;
    end
    while (cycle < target - 1) align();
  endtask

  function automatic void cond_eval(int op, int slot, logic [31:0] mask, logic [31:0] value);
    bit term;
    if (!kept.exists(slot)) begin
      fail($sformatf("no read kept in slot %0d", slot));
      return;
    end
    term = (kept[slot] & mask) == value;
    case (op)
      0: cond_flag = term;
      1: cond_flag = cond_flag && term;
      default: cond_flag = cond_flag || term;
    endcase
  endfunction

  // parity injection into the store RAM's simulation array
  task automatic flip_store(int unsigned addr, logic [33:0] mask);
`ifndef HUB_NO_STORE_PATH
    dut.u_store.u_ram.mem_q[addr] = dut.u_store.u_ram.mem_q[addr] ^ mask;
`else
    fail("no store path in this build");
`endif
  endtask

  // measures
  function automatic void measure(string name, longint value, longint limit, string unit);
    $display("MEASURE %s %0d %s", name, value, unit);
    if (value > limit) fail($sformatf("%s is %0d %s, more than %0d", name, value, unit, limit));
  endfunction

  // commands
  int fd;

  function automatic bit read_args(int n);
    for (int i = 0; i < n; i++) begin
      if ($fscanf(fd, "%h", arg[i]) != 1) begin
        fail("stimulus ends inside a command");
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic string read_word();
    string text;
    if ($fscanf(fd, "%s", text) != 1) fail("stimulus ends inside a command");
    return text;
  endfunction

  task automatic dispatch(eng_op_e op, int n);
    if (!read_args(n)) return;
    if (int'(arg[0]) >= NENG || int'(arg[0]) < FIRST_MODEL) begin
      fail($sformatf("no engine model %0d", arg[0]));
      return;
    end
    eng_sel = int'(arg[0]);
    eng_op = op;
    ->eng_event;
    #1;
  endtask

  task automatic align();
    @(posedge clk);
    #1;
  endtask

  task automatic run_commands();
    string command;
    string text;
    logic [MAX_SCAN-1:0] din;
    logic [MAX_SCAN-1:0] dout;
    logic [MAX_SCAN-1:0] expected;
    logic [MAX_SCAN-1:0] care;
    int len;
    forever begin
      if ($fscanf(fd, "%s", command) != 1) begin
        fail("stimulus has no end command");
        return;
      end
      command_count++;
      case (command)
        "end": return;
        "note": begin
          text = read_word();
          $display("%0d: %s", cycle, text);
        end

        // resets and waits
        "rst":
        if (read_args(1)) begin
          hub_reset(int'(arg[0]));
          place_ref = release_at;
        end
        "rstbg": if (read_args(2)) reset_bg(int'(arg[0]), int'(arg[1]));
        "rstpg": if (read_args(3)) reset_on_program(int'(arg[0]), int'(arg[1]), 4, arg[2]);
        "erst": if (read_args(2)) engine_reset(arg[0][NENG-1:0], int'(arg[1]));
        "erstset": if (read_args(1)) eng_rst_n = ~arg[0][NENG-1:0];
        "erstbg": if (read_args(3)) engine_reset_bg(arg[0][NENG-1:0], int'(arg[1]), int'(arg[2]));
        "erston": if (read_args(4)) engine_reset_on(int'(arg[0]), arg[1][11:0], int'(arg[2]), arg[3]);
        "bgwait": while (bg_busy != 0) align();
        "idle": if (read_args(1)) repeat (int'(arg[0])) align();
        "ready":
        if (read_args(1)) begin
          longint start;
          start = cycle;
          while (repair_ready !== 1'b1 && cycle - start <= longint'(arg[0])) align();
          if (repair_ready !== 1'b1) fail($sformatf("repair_ready_o low after %0d cycles", arg[0]));
          @(negedge clk);
          align();
        end
        "waitout":
        if (read_args(3)) begin
          longint start;
          start = cycle;
          while (out_level(int'(arg[0])) !== arg[1][0] && cycle - start <= longint'(arg[2])) begin
            align();
          end
          if (out_level(int'(arg[0])) !== arg[1][0]) begin
            fail($sformatf("output %0d not %b within %0d cycles", arg[0], arg[1][0], arg[2]));
          end
        end
        "eload":
        if (read_args(2)) begin
          longint start;
          bit all;
          start = cycle;
          forever begin
            all = 1'b1;
            for (int e = 0; e < NENG; e++) if (arg[0][e] && !eng_loaded[e]) all = 1'b0;
            if (all || cycle - start > longint'(arg[1])) break;
            align();
          end
          if (!all) fail($sformatf("engines %b not loaded within %0d cycles", arg[0][NENG-1:0], arg[1]));
        end
        "outs":
        if (read_args(2)) begin
          if ((({hub_err, irq, repair_ready} ^ arg[0][2:0]) & arg[1][2:0]) !== '0) begin
            fail($sformatf("hub_err_o %b irq_o %b repair_ready_o %b, expected %b care %b", hub_err,
                           irq, repair_ready, arg[0][2:0], arg[1][2:0]));
          end
        end
        "tmark": mark_at = cycle;

        // measures
        "mready":
        if (read_args(1)) begin
          text = read_word();
          if (ready_at < 0) fail("repair_ready_o not seen since the reset release");
          else measure(text, ready_at - release_at, longint'(arg[0]), "cycles");
        end
        "mworst":
        if (read_args(2)) begin
          int worst;
          text = read_word();
          worst = -1;
          for (int e = 0; e < NENG; e++) begin
            if (arg[0][e]) begin
`ifdef HUB_POST
              if (e == 0 && post_worst > worst) worst = post_worst;
`endif
              if (eng_worst[e] > worst) worst = eng_worst[e];
            end
          end
          measure(text, worst, longint'(arg[1]), "cycles");
        end
        "mtime":
        if (read_args(1)) begin
          text = read_word();
          measure(text, cycle - mark_at, longint'(arg[0]), "cycles");
        end
        "maccess":
        if (read_args(1)) begin
          text = read_word();
          measure(text, last_access_cycles, longint'(arg[0]), "cycles");
        end

        // engine models
        "ews": dispatch(EOP_WAITS, 2);
        "erep": dispatch(EOP_REPAIR, 3);
        "eorig": dispatch(EOP_ORIGIN, 3);
        "estat": dispatch(EOP_STATUS, 2);
        "eready": dispatch(EOP_READY, 2);
        "eerr": dispatch(EOP_ERROR, 3);
        "eloadon": dispatch(EOP_LOAD_ON, 2);
        "egap": dispatch(EOP_GAP, 2);
        "eclr": dispatch(EOP_CLEAR_ANSWERS, 1);
        "elogclr": dispatch(EOP_CLEAR_LOG, 1);
        "egot": dispatch(EOP_CHECK_GOT, 4);
        "ereads": dispatch(EOP_CHECK_READS, 3);
        "erepchk": dispatch(EOP_CHECK_REPAIR, 3);
        "eask": dispatch(EOP_ASK, 5);
        "easkchk": dispatch(EOP_CHECK_ASK, 4);
        "easkmeet":
        if (read_args(5)) begin
          logic [31:0] held;
          logic [31:0] old_word;
          logic [31:0] new_word;
          bit held_err;
          int word_class;
          int unsigned macro;
          macro = int'(arg[1]);
          old_word = arg[2][31:0];
          new_word = arg[3][31:0];
          eng_sel = int'(arg[0]);
          eng_op = EOP_CHECK_ASK_MEET;
          ->eng_event;
          #1;
          apb_transfer(1'b0, 16'h060 + 16'(4 * eng_sel), '0, 4'h0, held, held_err);
          word_class = ask_seen_data === old_word ? (held[macro] ? 1 : 0) :
              ask_seen_data === new_word ? (held[macro] ? 3 : 2) : -1;
          $display("%0d: engine %0d macro %0d answered %h, HELD %b", cycle, eng_sel, macro,
                   ask_seen_data, held[macro]);
          if (!ask_seen_got || ask_seen_err !== 1'b0 || held_err) begin
            fail($sformatf("engine %0d macro %0d: no clean answer (got %b err %b) or HELD read error",
                           eng_sel, macro, ask_seen_got, ask_seen_err));
          end else if (word_class < 0) begin
            fail($sformatf("engine %0d macro %0d: answer %h is neither %h nor %h", eng_sel, macro,
                           ask_seen_data, old_word, new_word));
          end else if (!arg[4][word_class]) begin
            fail($sformatf("engine %0d macro %0d: answer %h with HELD %b", eng_sel, macro,
                           ask_seen_data, held[macro]));
          end else if (word_class < meet_last_class) begin
            fail($sformatf("engine %0d macro %0d: answer %h with HELD %b after a later outcome",
                           eng_sel, macro, ask_seen_data, held[macro]));
          end
          if (word_class >= 0) begin
            meet_classes[word_class] = 1'b1;
            meet_last_class = word_class;
          end
        end
        "easkend":
        if (read_args(1)) begin
          if ((meet_classes & arg[0][3:0]) != arg[0][3:0]) begin
            fail($sformatf("outcomes %b seen over the sweep, expected %b among them", meet_classes,
                           arg[0][3:0]));
          end
          meet_classes = '0;
          meet_last_class = 0;
        end
        "eworst":
        if (read_args(2)) begin
          if (eng_worst[int'(arg[0])] > int'(arg[1])) begin
            fail($sformatf("engine %0d: fuse answer after %0d cycles, more than %0d", arg[0],
                           eng_worst[int'(arg[0])], arg[1]));
          end
        end
        "ecount":
        if (read_args(4)) begin
          // all ones is a count that is not checked
          if ((arg[1][31:0] != '1 && eng_reads[int'(arg[0])] != int'(arg[1])) ||
              (arg[2][31:0] != '1 && eng_writes[int'(arg[0])] != int'(arg[2])) ||
              (arg[3][31:0] != '1 && eng_slverrs[int'(arg[0])] != int'(arg[3]))) begin
            fail($sformatf("engine %0d: %0d reads %0d writes %0d errors, expected %0d %0d %0d",
                           arg[0], eng_reads[int'(arg[0])], eng_writes[int'(arg[0])],
                           eng_slverrs[int'(arg[0])], arg[1], arg[2], arg[3]));
          end
        end
        "elen":
        if (read_args(2)) begin
          if (eng_last_length[int'(arg[0])] != int'(arg[1])) begin
            fail($sformatf("engine %0d: last transfer of %0d cycles, expected %0d", arg[0],
                           eng_last_length[int'(arg[0])], arg[1]));
          end
        end

        // fuse array
        "fclr": u_fuse.clear();
        "fw": if (read_args(2)) u_fuse.image[int'(arg[0])] = arg[1][31:0];
        "fchk":
        if (read_args(2)) begin
          if (u_fuse.image[int'(arg[0])] !== arg[1][31:0]) begin
            fail($sformatf("fuse word %0d is %h, expected %h", arg[0], u_fuse.image[int'(arg[0])],
                           arg[1][31:0]));
          end
        end
        "fnever": if (read_args(2)) u_fuse.never_blow[int'(arg[0])] = arg[1][31:0];
        "fextra": if (read_args(2)) u_fuse.extra_blow[int'(arg[0])] = arg[1][31:0];
        "frderr": if (read_args(2)) u_fuse.read_errors[int'(arg[0])] = int'(arg[1]);
        "fpgerr": if (read_args(2)) u_fuse.program_errors[int'(arg[0])] = int'(arg[1]);
        "flat": if (read_args(4)) u_fuse.set_latency(int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]));
        "fcut": if (read_args(1)) u_fuse.set_cut(int'(arg[0]));
        "fthaw": u_fuse.unfreeze();
        "fdump":
        for (int w = 0; w < FUSE_WORDS; w++) begin
          if (u_fuse.image[w] !== '0) $display("fuse %0d %h", w, u_fuse.image[w]);
        end
        "fsteps":
        if (read_args(1)) begin
          if (u_fuse.steps() != int'(arg[0])) begin
            fail($sformatf("%0d program steps, expected %0d", u_fuse.steps(), arg[0]));
          end
        end
        "fstep":
        if (read_args(3)) begin
          if (int'(arg[0]) >= u_fuse.steps()) begin
            fail($sformatf("no program step %0d", arg[0]));
          end else if (u_fuse.step_addr(int'(arg[0])) !== FAW'(arg[1]) ||
                       u_fuse.step_data(int'(arg[0])) !== arg[2][31:0]) begin
            fail($sformatf("program step %0d wrote %h to %0d, expected %h to %0d", arg[0],
                           u_fuse.step_data(int'(arg[0])), u_fuse.step_addr(int'(arg[0])),
                           arg[2][31:0], arg[1]));
          end
        end
        "flogclr": u_fuse.clear_log();

        // store
        "par": if (read_args(2)) flip_store(int'(arg[0]), arg[1][33:0]);

        // host apb
        "wr": if (read_args(3)) apb_write(arg[0][15:0], arg[1][31:0], 4'hF, arg[2][0]);
        "wrs": if (read_args(4)) apb_write(arg[0][15:0], arg[1][31:0], arg[2][3:0], arg[3][0]);
        "rd": if (read_args(4)) apb_read(arg[0][15:0], arg[1][31:0], arg[2][31:0], arg[3][1:0]);
        "poll": if (read_args(4)) poll(arg[0][15:0], arg[1][31:0], arg[2][31:0], longint'(arg[3]));
        "accclr": longest_access = 0;
        "ref": place_ref = access_at;
        "learn": if (read_args(3)) learn_edge(int'(arg[0]), arg[1][0], longint'(arg[2]));
        "learnv": if (read_args(1)) place_event = longint'(arg[0]);
        "place": if (read_args(1)) place_at(longint'(arg[0]) - PLACE_BIAS);
        "rdk":
        if (read_args(5)) begin
          apb_read(arg[0][15:0], arg[1][31:0], arg[2][31:0], arg[3][1:0]);
          kept[int'(arg[4])] = last_rdata;
        end
        "cond": if (read_args(4)) cond_eval(int'(arg[0]), int'(arg[1]), arg[2][31:0], arg[3][31:0]);
        "wrc":
        if (read_args(4)) begin
          cond_seen[cond_flag]++;
          apb_write(arg[0][15:0], arg[1][31:0], 4'hF, cond_flag ? arg[2][0] : arg[3][0]);
        end
        "rdc":
        if (read_args(7)) begin
          cond_seen[cond_flag]++;
          if (cond_flag) apb_read(arg[0][15:0], arg[1][31:0], arg[2][31:0], arg[5][1:0]);
          else apb_read(arg[0][15:0], arg[3][31:0], arg[4][31:0], arg[6][1:0]);
        end
        "condis":
        if (read_args(1) && cond_flag != arg[0][0]) begin
          fail($sformatf("kept condition %0d, expected %0d", cond_flag, arg[0][0]));
        end
        "condboth": begin
          if (cond_seen[0] == 0 || cond_seen[1] == 0) begin
            fail($sformatf("kept condition true %0d and false %0d times, expected both",
                           cond_seen[1], cond_seen[0]));
          end
          cond_seen = '{0, 0};
        end
        "apbtdo":
        if (read_args(4)) apb_after_shift(int'(arg[0]), arg[1][0], arg[2][15:0], arg[3][31:0]);
        "ordchk":
        if (read_args(3)) begin
          int reads;
          bit apb_first;
          reads = int'(eng_reads[int'(arg[0])]);
          apb_first = reads == int'(arg[1]);
          $display("%0d: %0d reads of engine %0d, APB access of %0d cycles, meet %b", cycle, reads,
                   arg[0], bg_cycles, meet_seen);
          if (!apb_first && reads != int'(arg[2])) begin
            fail($sformatf("engine %0d read %0d times, expected %0d or %0d", arg[0], reads,
                           arg[1], arg[2]));
          end else if (bg_err) begin
            fail("background APB access answered with pslverr");
          end else if (apb_first && bg_cycles != 2) begin
            fail($sformatf("APB access served first took %0d access cycles", bg_cycles));
          end else if (meet_seen && !apb_first) begin
            fail("bridge access served before the APB access that met it");
          end
          if (meet_seen) meet_count++;
        end
        "winord":
        if (read_args(5)) begin
          logic [31:0] word;
          logic [31:0] event_bits;
          bit read_err;
          bit event_err;
          int reads;
          bit window_first;
          reads = int'(eng_reads[int'(arg[0])]);
          apb_transfer(1'b0, 16'h400 + 16'(32'h80 * arg[0] + 4 * arg[1]), '0, 4'h0, word, read_err);
          apb_transfer(1'b0, 16'h014, '0, 4'h0, event_bits, event_err);
          window_first = !bg_err;
          $display("%0d: window write %s after %0d access cycles, word %h, EVENT %h, %0d reads", cycle,
                   bg_err ? "refused" : "taken", bg_cycles, word, event_bits, reads);
          if (read_err || event_err || reads != int'(arg[4]) || !event_bits[2]) begin
            fail($sformatf("collect of engine %0d: %0d reads, EVENT %h", arg[0], reads,
                           event_bits));
          end else if (window_first && (word !== arg[2][31:0] || event_bits[9])) begin
            fail($sformatf("window write taken, then word %h and EVENT %h", word, event_bits));
          end else if (!window_first && (word !== arg[3][31:0] || !event_bits[9])) begin
            fail($sformatf("window write refused, then word %h and EVENT %h", word, event_bits));
          end
          meet_classes[window_first] = 1'b1;
        end
        "trsttdo": if (read_args(2)) trst_after_shift(int'(arg[0]), int'(arg[1]));
        "onceck":
        if (read_args(2)) begin
          logic [31:0] event_bits;
          bit event_err;
          int reads;
          reads = int'(eng_reads[int'(arg[0])]);
          apb_transfer(1'b0, 16'h014, '0, 4'h0, event_bits, event_err);
          $display("%0d: %0d reads of engine %0d, EVENT %h", cycle, reads, arg[0], event_bits);
          if (reads != 0 && reads != int'(arg[1])) begin
            fail($sformatf("engine %0d read %0d times, expected 0 or %0d", arg[0], reads, arg[1]));
          end else if (event_err || event_bits[2] !== (reads != 0) || event_bits[9] !== 1'b0) begin
            fail($sformatf("EVENT %h after %0d reads of engine %0d", event_bits, reads, arg[0]));
          end
          if (reads != 0) once_taken++;
        end
        "oncemin":
        if (read_args(1)) begin
          if (once_taken < int'(arg[0])) begin
            fail($sformatf("%0d accesses completed, expected at least %0d", once_taken, arg[0]));
          end
          once_taken = 0;
        end
        "meetmin":
        if (read_args(1)) begin
          if (meet_count < int'(arg[0])) begin
            fail($sformatf("%0d APB and bridge accesses met, expected at least %0d", meet_count,
                           arg[0]));
          end
          meet_count = 0;
        end
        "maccmax":
        if (read_args(1)) begin
          text = read_word();
          measure(text, longest_access, longint'(arg[0]), "cycles");
        end
        "acc":
        if (read_args(2)) begin
          if (last_access_cycles < int'(arg[0]) || last_access_cycles > int'(arg[1])) begin
            fail($sformatf("last access took %0d cycles, expected %0d to %0d", last_access_cycles,
                           arg[0], arg[1]));
          end
        end

        // tap
        "pready": if (read_args(1)) port_ready = arg[0][NPORT-1:0];
        "parked": if (read_args(1)) port_parked = arg[0][NPORT-1:0];
        "presets":
        if (read_args(2)) begin
          if (port_resets[int'(arg[0])] != int'(arg[1])) begin
            fail($sformatf("port %0d TAP reset %0d times, expected %0d", arg[0],
                           port_resets[int'(arg[0])], arg[1]));
          end
        end
        "tck": if (read_args(1)) u_tap.set_half_period(int'(arg[0]));
        "pathopen": if (read_args(1)) path_open = arg[0][0];
        "trst": u_tap.reset_trst();
        "trstbg": if (read_args(2)) u_tap.pulse_trst(int'(arg[0]), int'(arg[1]));
        "tapreset": u_tap.reset_tms();
        "tckidle": if (read_args(1)) u_tap.idle(int'(arg[0]));
        "ir", "dr":
        if (read_args(1)) begin
          len = int'(arg[0]);
          if ($fscanf(fd, "%h %h %h", din, expected, care) != 3) begin
            fail("stimulus ends inside a scan");
          end else begin
            if (command == "ir") u_tap.scan_ir_wide(len, din, dout);
            else u_tap.scan_dr_wide(len, din, dout);
            if (((dout ^ expected) & care) !== '0) begin
              fail($sformatf("%s scan of %0d bits: expected %h care %h seen %h", command, len,
                             expected & care, care, dout & care));
            end
          end
          align();
        end
        default: begin
          fail($sformatf("unknown command %s", command));
          return;
        end
      endcase
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test();
    end
  end

  always @(posedge clk) begin
    if (trace) begin
      $display("%0d rst %b erst %b ready %b rd %b %h ack %b pg %b %h %h ack %b freq %b fack %b sel %b en %b addr %h rdy %b",
               cycle, rst_n, eng_rst_n, repair_ready, fuse_rd_req, fuse_rd_addr, fuse_rd_ack,
               fuse_pg_req, fuse_pg_addr, fuse_pg_data, fuse_pg_ack, eng_fuse_req, eng_fuse_ack,
               eng_psel, eng_penable, eng_paddr, eng_pready);
    end
  end

  function automatic void finish_test();
    int unsigned model_errors;
    model_errors = 0;
    for (int e = 0; e < NENG; e++) model_errors += eng_errors[e];
    if (model_errors != 0) fail($sformatf("%0d engine model errors", model_errors));
    if (u_fuse.errors() != 0) fail($sformatf("%0d fuse array errors", u_fuse.errors()));
    for (int p = 0; p < NPORT; p++) begin
      if (port_errors[p] != 0) fail($sformatf("port %0d TAP: %0d errors", p, port_errors[p]));
    end
    if (x_cycles != 0) begin
      $display("unknown outputs in %0d cycles, first %0d, last %0d", x_cycles, x_first, x_last);
    end
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL: %s (%0d errors)", test_name, first_error, errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  initial begin
    string path;
    cycle = 0;
    rst_n = 1'b1;
    // A two-state start has no unknown-to-zero edge, so trst_ni is pulsed high
    // from 1 ps to 2 ps, away from the TCK edge at time zero, and the port TAP
    // models see their TRST fall 3 ps in, once the hub holds it low.
    trst_start = 1'b0;
    port_start = 1'b1;
    eng_rst_n = '1;
    port_ready = '1;
    port_parked = '1;
    errors = 0;
    first_error = "";
    armed = 1'b0;
    tck_armed = 1'b0;
    x_reported = 1'b0;
    x_cycles = 0;
    tck_x_reported = 1'b0;
    bus_reported = 1'b0;
    release_at = -1;
    ready_at = -1;
    mark_at = 0;
    bg_busy = 0;
    last_access_cycles = 0;
    longest_access = 0;
    meet_classes = '0;
    meet_last_class = 0;
    path_open = 1'b0;
    meet_seen = 1'b0;
    meet_count = 0;
    once_taken = 0;
`ifdef HUB_POST
    post_worst = -1;
`endif
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("stim=%s", path)) begin
      fail("no +stim= file given");
      finish_test();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_test();
    end
    // resets fall 1 ps in, so that a two-state start with random flop values
    // also resets asynchronously before the first clock edge
    #1;
    rst_n = 1'b0;
    trst_start = 1'b1;
    eng_rst_n = '0;
    #1;
    trst_start = 1'b0;
    #1;
    port_start = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    run_commands();
    finish_test();
  end

endmodule
