module tb_hub_jtag;

  timeunit 1ps; timeprecision 1ps;

  import cmb_hub_pkg::*;

  localparam cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT;
  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned NPORT = nport(CFG);
  localparam int unsigned FAW = fuse_addr_w(CFG);

`ifdef HUB_CHILD
  localparam bit WITH_CHILD = 1'b1;
`else
  localparam bit WITH_CHILD = 1'b0;
`endif
  localparam int unsigned CHILD_PORT = 2 * NENG;
  localparam cmb_hub_cfg_t CHILD_CFG = '{neng: 2, nchild: 1, fuse_words: 16,
                                         idcode: 32'h1CB2_1001};
  localparam int unsigned CPORT = WITH_CHILD ? nport(CHILD_CFG) : 1;
  localparam int unsigned NSLOT = NPORT + (WITH_CHILD ? CPORT : 0);

  localparam int unsigned TCK_HALF = 10_000;
  localparam int unsigned CLK_HALF = 1_042;
  localparam int unsigned MAX_REPORTS = 20;

  // port TAP models, the same table as the cases' model
  function automatic int unsigned root_ir(int unsigned p);
    int unsigned table_ir[19] = '{4, 5, 7, 4, 3, 6, 4, 8, 4, 5, 2, 7, 4, 6, 3, 5, 4, 6, 5};
    return table_ir[p];
  endfunction

  function automatic int unsigned child_ir(int unsigned p);
    int unsigned table_ir[5] = '{4, 7, 3, 5, 6};
    return table_ir[p];
  endfunction

  function automatic int unsigned dr_len(int unsigned p);
    return 1 + (7 * p) % 23;
  endfunction

  // clocks and pins
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic tck = 1'b1;
  logic trst_n = 1'b1;
  logic tms = 1'b0;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_oe;

  always #(CLK_HALF) clk = !clk;

  logic [NPORT-1:0] port_tms;
  logic [NPORT-1:0] port_tdi;
  logic [NPORT-1:0] port_tdo;
  logic [NPORT-1:0] port_trst_n;
  logic [NPORT-1:0] port_ready = '1;

  logic [CPORT-1:0] child_tms;
  logic [CPORT-1:0] child_tdi;
  logic [CPORT-1:0] child_tdo;
  logic [CPORT-1:0] child_trst_n;
  logic [CPORT-1:0] child_ready = '1;

  // per slot: root ports, then the child's ports
  logic [NSLOT-1:0][3:0] slot_state;
  logic [NSLOT-1:0] slot_parked = '0;
  logic [NSLOT-1:0] slot_trst_n;
  int unsigned slot_errors[NSLOT];
  int unsigned slot_ir[NSLOT];

  // apb of the root
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic repair_ready;
  logic child_repair_ready;

  // root hub with its fuse array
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
  logic [NENG-1:0] eng_psel;
  logic [NENG-1:0] eng_fuse_ack;
  logic [NENG-1:0][31:0] eng_fuse_data;
  logic [NENG-1:0] eng_fuse_err;
  logic eng_penable, eng_pwrite, irq, hub_err;
  logic [ENG_ADDR_W-1:0] eng_paddr;
  logic [31:0] eng_pwdata;
  logic [3:0] eng_pstrb;
  logic [2:0] eng_pprot;

  cmb_hub_top #(.CFG(CFG)) u_hub (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tck_i          (tck),
      .trst_ni        (trst_n),
      .tms_i          (tms),
      .tdi_i          (tdi),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .port_tms_o     (port_tms),
      .port_tdi_o     (port_tdi),
      .port_tdo_i     (port_tdo),
      .port_trst_no   (port_trst_n),
      .port_ready_i   (port_ready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .eng_psel_o     (eng_psel),
      .eng_penable_o  (eng_penable),
      .eng_pwrite_o   (eng_pwrite),
      .eng_paddr_o    (eng_paddr),
      .eng_pwdata_o   (eng_pwdata),
      .eng_pstrb_o    (eng_pstrb),
      .eng_pprot_o    (eng_pprot),
      .eng_prdata_i   ('0),
      .eng_pready_i   ('1),
      .eng_pslverr_i  ('0),
      .eng_rst_ni     ('1),
      .eng_fuse_req_i ('0),
      .eng_fuse_addr_i('0),
      .eng_fuse_ack_o (eng_fuse_ack),
      .eng_fuse_data_o(eng_fuse_data),
      .eng_fuse_err_o (eng_fuse_err),
      .fuse_rd_req_o  (fuse_rd_req),
      .fuse_rd_addr_o (fuse_rd_addr),
      .fuse_rd_ack_i  (fuse_rd_ack),
      .fuse_rd_data_i (fuse_rd_data),
      .fuse_rd_err_i  (fuse_rd_err),
      .fuse_pg_req_o  (fuse_pg_req),
      .fuse_pg_addr_o (fuse_pg_addr),
      .fuse_pg_data_o (fuse_pg_data),
      .fuse_pg_ack_i  (fuse_pg_ack),
      .fuse_pg_err_i  (fuse_pg_err),
      .repair_ready_o (repair_ready),
      .irq_o          (irq),
      .hub_err_o      (hub_err)
  );

  cmb_hub_fuse_array #(.WORDS(CFG.fuse_words)) u_fuse (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_req_i (fuse_rd_req),
      .rd_addr_i(fuse_rd_addr),
      .rd_ack_o (fuse_rd_ack),
      .rd_data_o(fuse_rd_data),
      .rd_err_o (fuse_rd_err),
      .pg_req_i (fuse_pg_req),
      .pg_addr_i(fuse_pg_addr),
      .pg_data_i(fuse_pg_data),
      .pg_ack_o (fuse_pg_ack),
      .pg_err_o (fuse_pg_err)
  );

  // root ports
  for (genvar p = 0; p < NPORT; p++) begin : g_root
    assign slot_trst_n[p] = port_trst_n[p];
    if (WITH_CHILD && p == CHILD_PORT) begin : g_none
      assign slot_state[p] = '0;
      assign slot_errors[p] = 0;
      assign slot_ir[p] = 0;
    end else begin : g_tap
      cmb_hub_tap_model #(
          .IR_LEN(root_ir(p)),
          .IDCODE(32'h2000_0001 | p << 12),
          .DR_LEN(dr_len(p))
      ) u_tap (
          .tck_i   (tck),
          .trst_ni (port_trst_n[p]),
          .tms_i   (port_tms[p]),
          .tdi_i   (port_tdi[p]),
          .tdo_o   (port_tdo[p]),
          .tdo_oe_o(),
          .parked_i(slot_parked[p]),
          .state_o (slot_state[p]),
          .ir_o    (),
          .resets_o(),
          .errors_o(slot_errors[p])
      );
      assign slot_ir[p] = root_ir(p);
    end
  end

  // child hub on the first child port, with TAP models on its own ports
  if (WITH_CHILD) begin : g_child
    localparam int unsigned CFAW = fuse_addr_w(CHILD_CFG);
    logic rd_req, rd_ack, rd_err, pg_req, pg_ack, pg_err;
    logic [CFAW-1:0] rd_addr, pg_addr;
    logic [31:0] rd_data, pg_data;

    cmb_hub_top #(.CFG(CHILD_CFG)) u_hub (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .tck_i          (tck),
        .trst_ni        (port_trst_n[CHILD_PORT]),
        .tms_i          (port_tms[CHILD_PORT]),
        .tdi_i          (port_tdi[CHILD_PORT]),
        .tdo_o          (port_tdo[CHILD_PORT]),
        .tdo_oe_o       (),
        .port_tms_o     (child_tms),
        .port_tdi_o     (child_tdi),
        .port_tdo_i     (child_tdo),
        .port_trst_no   (child_trst_n),
        .port_ready_i   (child_ready),
        .psel_i         (1'b0),
        .penable_i      (1'b0),
        .pwrite_i       (1'b0),
        .paddr_i        ('0),
        .pwdata_i       ('0),
        .pstrb_i        ('0),
        .pprot_i        ('0),
        .prdata_o       (),
        .pready_o       (),
        .pslverr_o      (),
        .eng_psel_o     (),
        .eng_penable_o  (),
        .eng_pwrite_o   (),
        .eng_paddr_o    (),
        .eng_pwdata_o   (),
        .eng_pstrb_o    (),
        .eng_pprot_o    (),
        .eng_prdata_i   ('0),
        .eng_pready_i   ('1),
        .eng_pslverr_i  ('0),
        .eng_rst_ni     ('1),
        .eng_fuse_req_i ('0),
        .eng_fuse_addr_i('0),
        .eng_fuse_ack_o (),
        .eng_fuse_data_o(),
        .eng_fuse_err_o (),
        .fuse_rd_req_o  (rd_req),
        .fuse_rd_addr_o (rd_addr),
        .fuse_rd_ack_i  (rd_ack),
        .fuse_rd_data_i (rd_data),
        .fuse_rd_err_i  (rd_err),
        .fuse_pg_req_o  (pg_req),
        .fuse_pg_addr_o (pg_addr),
        .fuse_pg_data_o (pg_data),
        .fuse_pg_ack_i  (pg_ack),
        .fuse_pg_err_i  (pg_err),
        .repair_ready_o (child_repair_ready),
        .irq_o          (),
        .hub_err_o      ()
    );

    cmb_hub_fuse_array #(.WORDS(CHILD_CFG.fuse_words)) u_fuse (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .rd_req_i (rd_req),
        .rd_addr_i(rd_addr),
        .rd_ack_o (rd_ack),
        .rd_data_o(rd_data),
        .rd_err_o (rd_err),
        .pg_req_i (pg_req),
        .pg_addr_i(pg_addr),
        .pg_data_i(pg_data),
        .pg_ack_o (pg_ack),
        .pg_err_o (pg_err)
    );

    for (genvar q = 0; q < CPORT; q++) begin : g_port
      assign slot_trst_n[NPORT+q] = child_trst_n[q];
      cmb_hub_tap_model #(
          .IR_LEN(child_ir(q)),
          .IDCODE(32'h3000_0001 | q << 12),
          .DR_LEN(dr_len(q + 3))
      ) u_tap (
          .tck_i   (tck),
          .trst_ni (child_trst_n[q]),
          .tms_i   (child_tms[q]),
          .tdi_i   (child_tdi[q]),
          .tdo_o   (child_tdo[q]),
          .tdo_oe_o(),
          .parked_i(slot_parked[NPORT+q]),
          .state_o (slot_state[NPORT+q]),
          .ir_o    (),
          .resets_o(),
          .errors_o(slot_errors[NPORT+q])
      );
      assign slot_ir[NPORT+q] = child_ir(q);
    end
  end else begin : g_no_child
    assign child_repair_ready = 1'b1;
    assign child_tms = '0;
    assign child_tdi = '0;
    assign child_tdo = '0;
    assign child_trst_n = '0;
  end

  // checks
  int unsigned errors = 0;
  int unsigned cycles = 0;
  bit done = 1'b0;
  int unsigned max_cycles = 200_000;
  string test_name = "hub_jtag";

  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t ps, cycle %0d: %s", $time, cycles, what);
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    return -1;
  endfunction

  task automatic finish();
    int unsigned tap_errors = 0;
    for (int s = 0; s < NSLOT; s++) tap_errors += slot_errors[s];
    if (tap_errors != 0) report($sformatf("%0d errors counted by the port TAP models", tap_errors));
    if (!done)
      $display("TEST %s %s", test_name, errors == 0 ? "PASS" : $sformatf("FAIL (%0d errors)",
                                                                          errors));
    done = 1'b1;
    $finish;
  endtask

  task automatic clk_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    @(negedge clk);
    psel = 1'b1;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waited++;
      if (waited > 200) begin
        report($sformatf("APB access to %h: no pready in 200 cycles", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  function automatic void check_ports(string states, string trsts);
    for (int s = 0; s < NSLOT; s++) begin
      int want = hex_digit(states[s]);
      if (want >= 0 && slot_state[s] !== want[3:0])
        report($sformatf("slot %0d: TAP state expected %0d, seen %0d", s, want, slot_state[s]));
      if (slot_trst_n[s] !== (trsts[s] == "1"))
        report($sformatf("slot %0d: port TRST expected %c, seen %b", s, trsts[s],
                         slot_trst_n[s]));
    end
  endfunction

  // one TCK cycle: falling edge with the new TMS and TDI, checks, rising edge
  task automatic tck_cycle(input logic tms_v, input logic tdi_v, input logic tdo_exp,
                           input logic tdo_care, input logic oe_exp, input string states,
                           input string parked, input string trsts);
    tck = 1'b0;
    tms = tms_v;
    tdi = tdi_v;
    for (int s = 0; s < NSLOT; s++) slot_parked[s] = parked[s] == "1";
    #(TCK_HALF / 2);
    if (tdo_care && tdo !== tdo_exp)
      report($sformatf("TMS %b TDI %b: TDO expected %b, seen %b", tms_v, tdi_v, tdo_exp, tdo));
    if (tdo_oe !== oe_exp)
      report($sformatf("tdo_oe_o expected %b, seen %b", oe_exp, tdo_oe));
    check_ports(states, trsts);
    #(TCK_HALF - TCK_HALF / 2);
    tck = 1'b1;
    #(TCK_HALF);
    cycles++;
  endtask

  initial begin
    string path;
    string cmd;
    int fd;
    int unsigned waited;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("stim=%s", path)) report("no +stim= given");
    else fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", path));
      finish();
    end

    // Every reset and power good falls from high, so that each asynchronous
    // reset sees an edge. TCK runs a few cycles in reset with power good low.
    // A TAP whose TRST comes from a hub may start low with no edge and is then
    // reset only by TCK, so assertions stay off until that has happened.
    $assertoff;
    #1;
    trst_n = 1'b0;
    rst_n = 1'b0;
    port_ready = '0;
    child_ready = '0;
    repeat (4) begin
      #(TCK_HALF) tck = 1'b0;
      #(TCK_HALF) tck = 1'b1;
    end
    port_ready = '1;
    child_ready = '1;
    $asserton;
    clk_cycles(8);
    rst_n = 1'b1;
    waited = 0;
    while (!(repair_ready === 1'b1 && child_repair_ready === 1'b1)) begin
      clk_cycles(1);
      waited++;
      if (waited > 20_000) begin
        report("repair_ready_o not high within 20,000 cycles");
        finish();
      end
    end

    while (!done) begin
      if ($fscanf(fd, "%s", cmd) != 1) begin
        report("vector file ends without E");
        finish();
      end
      if (cycles > max_cycles) begin
        report($sformatf("watchdog: more than %0d TCK cycles", max_cycles));
        finish();
      end
      case (cmd)
        "N": void'($fscanf(fd, "%s", cmd));
        "T": begin
          int count;
          string ir;
          void'($fscanf(fd, "%d", count));
          if (count != NSLOT) report($sformatf("vectors for %0d slots, bench has %0d", count,
                                               NSLOT));
          for (int s = 0; s < count; s++) begin
            void'($fscanf(fd, "%s", ir));
            if (s < NSLOT && ir != (slot_ir[s] == 0 ? "-" : $sformatf("%0d", slot_ir[s])))
              report($sformatf("slot %0d: vectors for IR %s, bench has %0d", s, ir, slot_ir[s]));
          end
        end
        "C": begin
          int tms_v, tdi_v, exp_v, care_v, oe_v;
          string states, parked, trsts;
          void'($fscanf(fd, "%d %d %d %d %d %s %s %s", tms_v, tdi_v, exp_v, care_v, oe_v,
                        states, parked, trsts));
          tck_cycle(tms_v[0], tdi_v[0], exp_v[0], care_v[0], oe_v[0], states, parked, trsts);
        end
        "P": begin
          int hub, port, level;
          void'($fscanf(fd, "%d %d %d", hub, port, level));
          if (hub == 0) port_ready[port] = level[0];
          else child_ready[port] = level[0];
        end
        "B": begin
          int hub, port, delay, width;
          void'($fscanf(fd, "%d %d %d %d", hub, port, delay, width));
          fork
            begin
              #(delay);
              if (hub == 0) port_ready[port] = 1'b0;
              else child_ready[port] = 1'b0;
              #(width);
              if (hub == 0) port_ready[port] = 1'b1;
              else child_ready[port] = 1'b1;
            end
          join_none
        end
        "S": begin
          string states, trsts;
          void'($fscanf(fd, "%s %s", states, trsts));
          check_ports(states, trsts);
        end
        "D": begin
          int ps;
          void'($fscanf(fd, "%d", ps));
          #(ps);
        end
        "R": begin
          int level;
          void'($fscanf(fd, "%d", level));
          trst_n = level[0];
        end
        "K": begin
          int n;
          void'($fscanf(fd, "%d", n));
          clk_cycles(n);
        end
        "W": begin
          int hub;
          logic [31:0] addr, data, rdata;
          logic err;
          void'($fscanf(fd, "%d %h %h", hub, addr, data));
          apb(1'b1, addr[15:0], data, rdata, err);
          if (err !== 1'b0) report($sformatf("APB write %h of %h: PSLVERR", addr, data));
        end
        "Q": begin
          int hub;
          logic [31:0] addr, want, mask, rdata;
          logic err;
          void'($fscanf(fd, "%d %h %h %h", hub, addr, want, mask));
          apb(1'b0, addr[15:0], '0, rdata, err);
          if (err !== 1'b0 || (rdata & mask) !== want)
            report($sformatf("APB read %h: expected %h (mask %h), seen %h, PSLVERR %b", addr,
                             want, mask, rdata, err));
        end
        "E": finish();
        default: begin
          report($sformatf("unknown vector command %s", cmd));
          finish();
        end
      endcase
    end
  end

endmodule
