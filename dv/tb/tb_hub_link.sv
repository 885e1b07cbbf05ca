module tb;

  timeunit 1ps; timeprecision 1ps;

  import cmb_hub_pkg::*;

`ifdef HUB_DEFAULT
  localparam cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT;
`else
  localparam cmb_hub_cfg_t CFG = '{neng: 2, nchild: 2, fuse_words: 16, idcode: 32'h1CB2_0001};
`endif
  localparam int NPORT = 2 * CFG.neng + CFG.nchild;
  localparam int STATUS_W = 16;
  localparam int ACCESS_W = 44;
  localparam int DR_MAX = NPORT + 2 + STATUS_W + ACCESS_W + 32;

  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_BYPASS = 4'b1111;
  localparam logic [3:0] IR_CAPTURE = 4'b0101;
  localparam int LOST_BIT = 11;
  localparam int REFUSED_BIT = 13;

  typedef enum logic [3:0] {
    TLR,
    RTI,
    SEL_DR,
    CAP_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPD_DR,
    SEL_IR,
    CAP_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPD_IR
  } state_e;

  function automatic state_e next_state(state_e s, logic tms);
    case (s)
      TLR: return tms ? TLR : RTI;
      RTI: return tms ? SEL_DR : RTI;
      SEL_DR: return tms ? SEL_IR : CAP_DR;
      CAP_DR: return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms ? UPD_DR : PAUSE_DR;
      PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms ? UPD_DR : SHIFT_DR;
      UPD_DR: return tms ? SEL_DR : RTI;
      SEL_IR: return tms ? TLR : CAP_IR;
      CAP_IR: return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms ? UPD_IR : PAUSE_IR;
      PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms ? UPD_IR : SHIFT_IR;
      default: return tms ? SEL_DR : RTI;
    endcase
  endfunction

  // port taps behind the hub, of different ir lengths
  function automatic int ir_len(int p);
    return 3 + (p % 6);
  endfunction

  function automatic logic [7:0] ir_capture(int p);
    return 8'((p << 2) | 1);
  endfunction

  function automatic logic [31:0] port_idcode(int p);
    return 32'h5000_0001 | (32'(p) << 12);
  endfunction

  // clocks and pins
  localparam int TCK_Q = 5000;
  logic clk_i = 1'b0;
  logic tck_i = 1'b0;
  always #1042 clk_i = ~clk_i;

  logic rst_ni;
  logic trst_ni;
  logic tms_i;
  logic tdi_i;
  logic tdo_o;
  logic tdo_oe_o;
  logic [NPORT-1:0] port_tms_o;
  logic [NPORT-1:0] port_tdi_o;
  logic [NPORT-1:0] port_tdo_i;
  logic [NPORT-1:0] port_trst_no;
  logic [NPORT-1:0] port_ready_i;

  logic host_rti;
  logic host_tlr;
  logic net_capture;
  logic net_update;
  logic [NPORT-1:0] net_link;
  logic hub_tdo;
  logic [NPORT-1:0] link_tck;
  logic [NPORT-1:0] link_copy;
  logic lost_flag;
  logic refused_flag;
  logic lost_event;
  logic refused_event;
  cmb_pkg::cmb_bus_req_t bus_req;
  logic bus_ack;
  cmb_pkg::cmb_bus_rsp_t bus_rsp;

  cmb_hub_access #(
      .CFG(CFG)
  ) u_access (
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (hub_tdo),
      .tdo_oe_o      (tdo_oe_o),
      .host_rti_o    (host_rti),
      .host_tlr_o    (host_tlr),
      .net_capture_o (net_capture),
      .net_update_o  (net_update),
      .net_link_o    (net_link),
      .link_i        (link_tck),
      .link_lost_i   (lost_flag),
      .link_refused_i(refused_flag),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bus_req_o     (bus_req),
      .bus_ack_i     (bus_ack),
      .bus_rsp_i     (bus_rsp),
      .status_word_i (16'h00F8)
  );

  cmb_hub_link #(
      .CFG(CFG)
  ) u_link (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .hub_tdo_i      (hub_tdo),
      .host_rti_i     (host_rti),
      .host_tlr_i     (host_tlr),
      .net_capture_i  (net_capture),
      .net_update_i   (net_update),
      .net_link_i     (net_link),
      .tdo_o          (tdo_o),
      .port_tms_o     (port_tms_o),
      .port_tdi_o     (port_tdi_o),
      .port_tdo_i     (port_tdo_i),
      .port_trst_no   (port_trst_no),
      .port_ready_i   (port_ready_i),
      .link_o         (link_tck),
      .link_copy_o    (link_copy),
      .lost_flag_o    (lost_flag),
      .refused_flag_o (refused_flag),
      .lost_event_o   (lost_event),
      .refused_event_o(refused_event)
  );

  // register file stand-in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_ack <= 1'b0;
      bus_rsp <= '0;
    end else begin
      bus_ack <= bus_req.valid & ~bus_ack;
      bus_rsp <= '{err: 1'b0, rdata: {20'hA5A5A, bus_req.addr}};
    end
  end

  // port taps; a port without power good drives noise
  state_e pst[NPORT];
  logic [7:0] pir[NPORT];
  logic [NPORT-1:0] ptdo_q;
  logic [NPORT-1:0] noise;

  always #3100 noise = NPORT'($urandom);

  for (genvar p = 0; p < NPORT; p++) begin : g_tap
    logic [ 7:0] irs;
    logic [31:0] dr;

    always @(posedge tck_i or negedge port_trst_no[p]) begin
      if (!port_trst_no[p]) begin
        pst[p] <= TLR;
        pir[p] <= 8'd1;
      end else begin
        case (pst[p])
          TLR: pir[p] <= 8'd1;
          CAP_IR: irs <= ir_capture(p) & 8'((1 << ir_len(p)) - 1);
          SHIFT_IR: irs <= (irs >> 1) | 8'(port_tdi_o[p] << (ir_len(p) - 1));
          UPD_IR: pir[p] <= irs;
          CAP_DR: dr <= (pir[p] == 8'd1) ? port_idcode(p) : 32'd0;
          SHIFT_DR: dr <= (dr >> 1) | (32'(port_tdi_o[p]) << ((pir[p] == 8'd1) ? 31 : 0));
          default: ;
        endcase
        pst[p] <= next_state(pst[p], port_tms_o[p]);
      end
    end

    always @(negedge tck_i or negedge port_trst_no[p]) begin
      if (!port_trst_no[p]) ptdo_q[p] <= 1'b0;
      else if (pst[p] == SHIFT_IR) ptdo_q[p] <= irs[0];
      else if (pst[p] == SHIFT_DR) ptdo_q[p] <= dr[0];
      else ptdo_q[p] <= 1'b0;
    end

    assign port_tdo_i[p] = port_ready_i[p] ? ptdo_q[p] : noise[p];
  end

  // reference model of the link rules
  state_e                hst;
  logic   [         3:0] m_ir;
  logic   [         3:0] m_irs;
  logic                  m_so;
  logic                  m_ao;
  logic                  m_dr        [DR_MAX];
  int                    m_dr_len;
  logic                  m_clear;
  logic   [   NPORT-1:0] m_pending;
  logic   [   NPORT-1:0] m_linked;
  logic                  m_lost_f;
  logic                  m_ref_f;
  logic                  m_lost_p;
  logic                  m_lost_late;
  logic                  m_ref_late;
  logic                  m_ref_p;
  logic                  m_rel;
  int                    m_cnt       [ NPORT];
  logic   [   NPORT-1:0] m_level;
  logic   [   NPORT-1:0] m_ok_prev;
  logic                  m_hub_tdo;
  int                    n_lost;
  int                    n_refused;
  int                    n_links;

  int                    errors = 0;
  int                    checks = 0;

  // The bridge fields of the segments are taken as they stand before the rising edge. The
  // bridge is a unit of its own, so this bench does not check them.
  logic   [STATUS_W-1:0] pre_status;
  logic   [ACCESS_W-1:0] pre_access;

  task automatic fail(string what);
    errors++;
    $display("tb_hub_link: FAIL at %0t: %s", $time, what);
  endtask

  // power good falls at once
  for (genvar p = 0; p < NPORT; p++) begin : g_ready
    always @(negedge port_ready_i[p]) begin
      m_cnt[p]   = 0;
      m_level[p] = 1'b0;
    end
  end

  task automatic model_reset();
    hst = TLR;
    m_ir = IR_IDCODE;
    m_so = 1'b0;
    m_ao = 1'b0;
    m_clear = 1'b0;
    m_pending = '0;
    m_linked = '0;
    m_lost_f = 1'b0;
    m_ref_f = 1'b0;
    m_lost_p = 1'b0;
    m_ref_p = 1'b0;
    m_lost_late = 1'b0;
    m_ref_late = 1'b0;
    m_rel = 1'b0;
    m_ok_prev = '0;
    m_hub_tdo = 1'b0;
  endtask

  task automatic model_capture_dr();
    m_dr_len = 0;
    if (m_ir == IR_HUBNET) begin
      for (int p = 0; p < NPORT; p++) m_dr[m_dr_len++] = m_linked[p];
      m_dr[m_dr_len++] = m_so;
      if (m_so) begin
        for (int b = 0; b < STATUS_W; b++) begin
          if (b >= 8 && b <= 10 || b >= 14) m_dr[m_dr_len+b] = 1'b0;
          else if (b == LOST_BIT) m_dr[m_dr_len+b] = m_lost_f;
          else if (b == REFUSED_BIT) m_dr[m_dr_len+b] = m_ref_f;
          else m_dr[m_dr_len+b] = pre_status[b];
        end
        m_dr_len += STATUS_W;
      end
      m_dr[m_dr_len++] = m_ao;
      if (m_ao) begin
        for (int b = 0; b < ACCESS_W; b++) m_dr[m_dr_len+b] = pre_access[b];
        m_dr_len += ACCESS_W;
      end
    end else if (m_ir == IR_IDCODE) begin
      for (int b = 0; b < 32; b++) m_dr[m_dr_len++] = CFG.idcode[b];
    end else begin
      m_dr[m_dr_len++] = 1'b0;
    end
  endtask

  task automatic model_rise(logic tms, logic tdi);
    logic so_next;
    m_clear = (hst == CAP_DR) && (m_ir == IR_HUBNET) && m_so;
    case (hst)
      TLR: begin
        m_ir = IR_IDCODE;
        m_so = 1'b0;
        m_ao = 1'b0;
      end
      CAP_IR:   m_irs = IR_CAPTURE;
      SHIFT_IR: m_irs = {tdi, m_irs[3:1]};
      UPD_IR:   m_ir = m_irs;
      CAP_DR:   model_capture_dr();
      SHIFT_DR: begin
        for (int b = 0; b < m_dr_len - 1; b++) m_dr[b] = m_dr[b+1];
        m_dr[m_dr_len-1] = tdi;
      end
      UPD_DR: begin
        if (m_ir == IR_HUBNET) begin
          so_next = m_dr[NPORT];
          m_ao = m_dr[NPORT+1+(m_so?STATUS_W : 0)];
          m_so = so_next;
        end
      end
      default:  ;
    endcase
    hst = next_state(hst, tms);
  endtask

  // The rules act on power good as it stands at the edge. An event of a port whose power good
  // fell since the last edge is raised one edge later, as the design samples power good once.
  task automatic model_fall();
    logic [NPORT-1:0] ok;
    logic [NPORT-1:0] late;
    logic [NPORT-1:0] lost;
    logic [NPORT-1:0] refused;
    logic lost_now;
    logic refused_now;
    ok = m_level;
    late = m_ok_prev & ~ok;
    lost = '0;
    refused = '0;
    if (hst == TLR) begin
      m_pending = '0;
      m_linked  = '0;
    end else begin
      if (hst == UPD_DR && m_ir == IR_HUBNET) begin
        for (int p = 0; p < NPORT; p++) m_pending[p] = m_dr[p];
      end
      lost = m_linked & ~ok;
      m_linked &= ~lost;
      m_pending &= ~lost;
      if (hst == RTI) begin
        refused = m_pending & ~m_linked & ~ok;
        if ((m_pending & ok & ~m_linked) != '0) n_links++;
        m_linked  = m_pending & ok;
        m_pending = m_pending & ok;
      end
    end
    lost_now = |(lost & ~late) | m_lost_late;
    refused_now = |(refused & ~late) | m_ref_late;
    m_lost_late = |(lost & late);
    m_ref_late = |(refused & late);
    if (hst == TLR) begin
      m_lost_f = 1'b0;
      m_ref_f  = 1'b0;
    end else begin
      m_lost_f = (m_lost_f & ~m_clear) | lost_now;
      m_ref_f  = (m_ref_f & ~m_clear) | refused_now;
    end
    if (|lost) n_lost++;
    if (|refused) n_refused++;
    m_lost_p = lost_now;
    m_ref_p = refused_now;
    m_rel = (hst != TLR);
    for (int p = 0; p < NPORT; p++) begin
      if (port_ready_i[p]) m_cnt[p] = (m_cnt[p] < 2) ? m_cnt[p] + 1 : 2;
      else m_cnt[p] = 0;
      m_level[p] = (m_cnt[p] >= 2);
    end
    m_ok_prev = m_level;
    if (hst == SHIFT_IR) m_hub_tdo = m_irs[0];
    else if (hst == SHIFT_DR) m_hub_tdo = m_dr[0];
    else m_hub_tdo = 1'b0;
  endtask

  // checks against the model
  function automatic logic [NPORT-1:0] exp_trst_n();
    logic host;
    host = trst_ni && hst != TLR && m_rel;
    return {NPORT{host}} & m_level;
  endfunction

  task automatic check_low();
    logic [NPORT-1:0] active;
    logic path;
    checks++;
    active = m_linked & m_level;
    if (link_tck !== m_linked)
      fail($sformatf("links %b, model %b (in effect %b, sampled %b, level %b)", link_tck, m_linked,
                     u_link.linked_q, u_link.ready_sampled, u_link.ready_level));
    if (lost_flag !== m_lost_f) fail($sformatf("LINK_LOST %b, model %b", lost_flag, m_lost_f));
    if (refused_flag !== m_ref_f)
      fail($sformatf("LINK_REFUSED %b, model %b", refused_flag, m_ref_f));
    if (tdo_oe_o !== (hst == SHIFT_IR || hst == SHIFT_DR)) fail("tdo enable");
    if (lost_event !== m_lost_p) fail("lost event to clk side");
    if (refused_event !== m_ref_p) fail("refused event to clk side");
    if (port_trst_no !== exp_trst_n())
      fail($sformatf("port trst %b, model %b", port_trst_no, exp_trst_n()));
    if (port_tms_o !== ({NPORT{tms_i}} & active))
      fail($sformatf("port tms %b, active %b", port_tms_o, active));
    if (m_hub_tdo !== 1'bx && hub_tdo !== m_hub_tdo)
      fail($sformatf("hub tdo %b, model %b in %s", hub_tdo, m_hub_tdo, hst.name()));
    path = hub_tdo;
    for (int p = 0; p < NPORT; p++) begin
      if (port_tdi_o[p] !== path) fail($sformatf("port %0d tdi", p));
      if (active[p]) path = port_tdo_i[p];
    end
    if (tdo_o !== path) fail("tdo at the end of the path");
  endtask

  task automatic check_high();
    if (port_trst_no !== exp_trst_n())
      fail($sformatf("port trst %b after rise, model %b", port_trst_no, exp_trst_n()));
    if (link_copy !== m_linked)
      fail($sformatf("link copy for clk %b after rise, model %b", link_copy, m_linked));
    for (int p = 0; p < NPORT; p++) begin
      if (m_linked[p] && m_level[p] && pst[p] != hst)
        fail($sformatf("linked port %0d in %s, host in %s", p, pst[p].name(), hst.name()));
    end
  endtask

  // one tck period; returns tdo as the host samples it
  logic last_tdo;


  task automatic tick(logic tms, logic tdi);
    tms_i = tms;
    tdi_i = tdi;
    #(TCK_Q);
    check_low();
    #(TCK_Q);
    last_tdo = tdo_o;
    pre_status = u_access.status_seg;
    pre_access = u_access.access_seg;
    tck_i = 1'b1;
    #1;
    model_rise(tms, tdi);
    #(TCK_Q - 1);
    check_high();
    #(TCK_Q);
    tck_i = 1'b0;
    #1;
    model_fall();
    #1;
  endtask

  task automatic trst_pulse();
    trst_ni = 1'b0;
    #1;
    model_reset();
    #(TCK_Q);
    check_low();
    trst_ni = 1'b1;
    #(TCK_Q);
  endtask

  task automatic goto_rti();
    while (hst != RTI) tick(hst != TLR, 1'b0);
  endtask

  task automatic idle(int n);
    for (int i = 0; i < n; i++) tick(1'b0, 1'b0);
  endtask

  // scans from run-test/idle back to run-test/idle, bit 0 first
  task automatic scan(bit ir, input logic bits[$], output logic out[$], input bit stay = 1'b0);
    out = {};
    tick(1'b1, 1'b0);
    if (ir) tick(1'b1, 1'b0);
    tick(1'b0, 1'b0);
    tick(1'b0, 1'b0);
    foreach (bits[i]) begin
      tick(i == bits.size() - 1, bits[i]);
      out.push_back(last_tdo);
    end
    tick(1'b1, 1'b0);
    if (!stay) tick(1'b0, 1'b0);
  endtask

  // chain layout in front of the hub's register, from the tdo end
  function automatic logic [NPORT-1:0] active_now();
    return m_linked & m_level;
  endfunction

  // ir scan: hub instruction and one instruction for every linked port
  task automatic ir_all(logic [3:0] hub_ir, bit ports_bypass);
    logic bits[$];
    logic out[$];
    logic [NPORT-1:0] active;
    active = active_now();
    for (int p = NPORT - 1; p >= 0; p--) begin
      if (active[p]) begin
        for (int b = 0; b < ir_len(p); b++) bits.push_back(ports_bypass ? 1'b1 : (b == 0));
      end
    end
    for (int b = 0; b < 4; b++) bits.push_back(hub_ir[b]);
    scan(1'b1, bits, out);
  endtask

  // hubnet dr scan with every linked port in bypass or idcode
  task automatic net_write(logic [NPORT-1:0] link, bit so, bit ao, output logic [15:0] status,
                           input bit stay = 1'b0, input logic [ACCESS_W-1:0] access = '0);
    logic bits[$];
    logic out[$];
    logic [NPORT-1:0] active;
    int pad;
    int base;
    bit shown;
    pad = 0;
    active = active_now();
    shown = m_so;
    for (int p = 0; p < NPORT; p++) begin
      if (active[p]) pad += port_dr_len(p);
    end
    for (int b = 0; b < pad; b++) bits.push_back(1'b0);
    for (int p = 0; p < NPORT; p++) bits.push_back(link[p]);
    bits.push_back(so);
    if (m_so) for (int b = 0; b < STATUS_W; b++) bits.push_back(1'b0);
    bits.push_back(ao);
    if (m_ao) for (int b = 0; b < ACCESS_W; b++) bits.push_back(access[b]);
    base   = pad + NPORT + 1;
    status = '0;
    scan(1'b0, bits, out, stay);
    if (shown) for (int b = 0; b < STATUS_W; b++) status[b] = out[base+b];
  endtask

  // dr length of a port tap as its own instruction gives it
  function automatic int port_dr_len(int p);
    return (pir[p] == 8'd1) ? 32 : 1;
  endfunction

  // link a set of ports through hubnet and run-test/idle
  task automatic link_set(logic [NPORT-1:0] link);
    logic [15:0] status;
    if (m_ir != IR_HUBNET) ir_all(IR_HUBNET, 1'b1);
    net_write(link, m_so, m_ao, status);
    idle(2);
  endtask

  // path length measured with a single one, as a host would
  task automatic measure(bit ir, output int len);
    logic bits[$];
    logic out [$];
    for (int b = 0; b < 400; b++) bits.push_back(b == 200);
    scan(ir, bits, out);
    len = -1;
    for (int b = 200; b < 400; b++) begin
      if (out[b] === 1'b1) begin
        len = b - 200;
        break;
      end
    end
  endtask

  // status through the hub's status segment, which clears the flags
  task automatic read_status(output logic [15:0] status);
    if (m_ir != IR_HUBNET) ir_all(IR_HUBNET, 1'b1);
    if (!m_so) net_write(m_linked, 1'b1, m_ao, status);
    net_write(m_linked, 1'b1, m_ao, status);
  endtask

  // expected checks of whole scans
  task automatic check_ir_length(string what);
    int len;
    int exp;
    logic [NPORT-1:0] active;
    active = active_now();
    exp = 4;
    for (int p = 0; p < NPORT; p++) if (active[p]) exp += ir_len(p);
    measure(1'b1, len);
    if (len != exp) fail($sformatf("%s: ir path %0d bits, expected %0d", what, len, exp));
  endtask

  task automatic check_idcodes(string what);
    logic bits[$];
    logic out[$];
    int pos;
    logic [NPORT-1:0] active;
    // every linked tap to idcode, the hub to bypass
    ir_all(IR_BYPASS, 1'b0);
    active = active_now();
    for (int b = 0; b < 32 * NPORT + 8; b++) bits.push_back(1'b1);
    scan(1'b0, bits, out);
    pos = 0;
    for (int p = NPORT - 1; p >= 0; p--) begin
      if (active[p]) begin
        logic [31:0] code;
        for (int b = 0; b < 32; b++) code[b] = out[pos+b];
        if (code !== port_idcode(p))
          fail($sformatf("%s: idcode %h at port %0d, expected %h", what, code, p, port_idcode(p)));
        pos += 32;
      end
    end
    if (out[pos] !== 1'b0) fail($sformatf("%s: hub bypass bit", what));
    if (out[pos+1] !== 1'b1) fail($sformatf("%s: path longer than expected", what));
  endtask

  task automatic expect_flags(bit lost, bit refused, string what);
    logic [15:0] status;
    read_status(status);
    if (status[LOST_BIT] !== lost || status[REFUSED_BIT] !== refused)
      fail($sformatf(
           "%s: LINK_LOST %b LINK_REFUSED %b, expected %b %b",
           what,
           status[LOST_BIT],
           status[REFUSED_BIT],
           lost,
           refused
           ));
  endtask

  task automatic ready_pulse(int p, int width);
    port_ready_i[p] = 1'b0;
    #(width);
    port_ready_i[p] = 1'b1;
  endtask

  // The bridge keeps the address of the last access without a reset, so one read gives the
  // access segment a known capture before random scans move it into LINK.
  task automatic prime_bridge();
    logic [15:0] status;
    ir_all(IR_HUBNET, 1'b1);
    net_write(m_linked, m_so, 1'b1, status);
    net_write(m_linked, m_so, 1'b1, status, 1'b0, ACCESS_W'(1));
    idle(60);
    net_write(m_linked, m_so, 1'b0, status);
  endtask

  // cases
  task automatic case_subsets();
    logic [NPORT-1:0] set;
    for (int i = 0; i < 12; i++) begin
      case (i)
        0: set = '0;
        1: set = NPORT'(1);
        2: set = NPORT'(1) << (NPORT - 1);
        3: set = '1;
        default: set = NPORT'($urandom);
      endcase
      link_set(set);
      if (link_tck !== set) fail($sformatf("subset %b linked as %b", set, link_tck));
      check_ir_length($sformatf("subset %b", set));
      check_idcodes($sformatf("subset %b", set));
    end
  endtask

  task automatic case_other_states();
    logic [15:0] status;
    logic [NPORT-1:0] prior;
    logic [NPORT-1:0] want;
    // update-dr, then every state but run-test/idle and test-logic-reset, then update-dr again
    logic walk[$] = '{1, 1, 0, 0, 0, 1, 0, 1, 0, 1, 1, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1};
    link_set(NPORT'(5));
    prior = m_linked;
    want  = ~prior;
    ir_all(IR_HUBNET, 1'b1);
    net_write(want, m_so, m_ao, status, 1'b1);
    if (hst != UPD_DR) fail("walk does not start in update-dr");
    foreach (walk[i]) begin
      tick(walk[i], 1'($urandom));
      if (hst == RTI || hst == TLR) fail("walk left the states it is meant to visit");
    end
    if (link_tck !== prior) fail("links changed outside run-test/idle");
    idle(1);
    if (link_tck !== m_pending) fail("links not applied in run-test/idle");
    if (m_ir == IR_HUBNET && link_tck === prior) fail("walk left the links as they were");
    check_ir_length("after other states");
  endtask

  task automatic case_tlr_tms();
    logic [15:0] status;
    link_set(NPORT'(3));
    ir_all(IR_HUBNET, 1'b1);
    net_write('1, m_so, m_ao, status);
    // test-logic-reset before run-test/idle
    for (int i = 0; i < 5; i++) tick(1'b1, 1'b0);
    if (link_tck !== '0) fail("test-logic-reset by tms left a port linked");
    idle(3);
    if (link_tck !== '0) fail("pending links survived test-logic-reset");
    check_ir_length("after test-logic-reset");
  endtask

  task automatic case_trst();
    logic bits[$];
    logic out [$];
    link_set('1);
    ir_all(IR_BYPASS, 1'b0);
    // cut a dr scan through the linked ports
    tick(1'b1, 1'b0);
    tick(1'b0, 1'b0);
    tick(1'b0, 1'b0);
    for (int i = 0; i < 20; i++) tick(1'b0, 1'($urandom));
    trst_pulse();
    if (port_trst_no !== '0) fail("port trst high after trst");
    idle(4);
    if (link_tck !== '0) fail("trst left a port linked");
    check_ir_length("after trst");
  endtask

  task automatic case_short_pulse();
    link_set(NPORT'(6));
    idle(1);
    // a pulse shorter than a tck period, between edges
    #(TCK_Q);
    fork
      ready_pulse(1, 2000);
      tick(1'b0, 1'b0);
    join
    idle(3);
    if (link_tck[1] !== 1'b0) fail("port stayed linked after a short loss");
    check_ir_length("after a short loss");
    expect_flags(1'b1, 1'b0, "short loss");
    expect_flags(1'b0, 1'b0, "after the capture that showed the loss");
  endtask

  task automatic case_stopped_pulse();
    link_set(NPORT'(4) | NPORT'(1));
    // tck stopped in run-test/idle while power good drops and returns
    #(50000);
    ready_pulse(2, 7000);
    #(50000);
    if (port_trst_no[2] !== 1'b0) fail("port trst high while power good is not yet synchronized");
    if (port_tms_o[2] !== 1'b0) fail("tms reaches a port without power good");
    idle(4);
    if (link_tck[2] !== 1'b0) fail("port stayed linked after a loss with tck stopped");
    check_ir_length("after a loss with tck stopped");
    check_idcodes("after a loss with tck stopped");
    expect_flags(1'b1, 1'b0, "loss with tck stopped");
  endtask

  task automatic case_refused();
    logic [15:0] status;
    port_ready_i[3] = 1'b0;
    idle(2);
    link_set(NPORT'(8) | NPORT'(1));
    if (link_tck !== NPORT'(1)) fail("a port without power good was linked");
    expect_flags(1'b0, 1'b1, "refused");
    expect_flags(1'b0, 1'b0, "after the capture that showed the refusal");
    port_ready_i[3] = 1'b1;
    idle(3);
    link_set(NPORT'(8) | NPORT'(1));
    if (link_tck !== (NPORT'(8) | NPORT'(1))) fail("port not linked once power good returned");
  endtask

  // power good falls in the cycle of the update
  task automatic case_update_meets_fall();
    logic bits[$];
    logic out[$];
    logic [NPORT-1:0] want;
    link_set(NPORT'(1));
    ir_all(IR_HUBNET, 1'b1);
    want = NPORT'(1) | NPORT'(2);
    for (int p = 0; p < NPORT; p++) begin
      if (active_now() & (NPORT'(1) << p))
        for (int b = 0; b < port_dr_len(p); b++) bits.push_back(1'b0);
    end
    for (int p = 0; p < NPORT; p++) bits.push_back(want[p]);
    bits.push_back(m_so);
    if (m_so) for (int b = 0; b < STATUS_W; b++) bits.push_back(1'b0);
    bits.push_back(m_ao);
    if (m_ao) for (int b = 0; b < ACCESS_W; b++) bits.push_back(1'b0);
    tick(1'b1, 1'b0);
    tick(1'b0, 1'b0);
    tick(1'b0, 1'b0);
    foreach (bits[i]) tick(i == bits.size() - 1, bits[i]);
    // exit1-dr to update-dr, with both ports losing power good in that cycle
    fork
      tick(1'b1, 1'b0);
      begin
        #(TCK_Q * 3);
        port_ready_i[0] = 1'b0;
        port_ready_i[1] = 1'b0;
      end
    join
    tick(1'b0, 1'b0);
    idle(2);
    port_ready_i[0] = 1'b1;
    port_ready_i[1] = 1'b1;
    idle(3);
    if (link_tck !== '0) fail("a port linked although power good fell with the update");
    expect_flags(1'b1, 1'b1, "update meets fall");
  endtask

  // random host moves, power-good pulses, stops and resets against the model
  task automatic case_random(int n);
    for (int i = 0; i < n; i++) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 3) trst_pulse();
      else if (pick < 8) begin
        int p;
        p = $urandom_range(0, NPORT - 1);
        fork
          ready_pulse(p, $urandom_range(200, 30000));
          tick(1'($urandom), 1'($urandom));
        join
      end else if (pick < 10) begin
        int p;
        p = $urandom_range(0, NPORT - 1);
        #($urandom_range(1000, 40000));
        ready_pulse(p, $urandom_range(100, 20000));
        #($urandom_range(1000, 40000));
      end else if (pick < 14) begin
        goto_rti();
        link_set(NPORT'($urandom));
      end else if (pick < 16) begin
        logic [15:0] status;
        goto_rti();
        read_status(status);
      end else if (pick < 18) begin
        goto_rti();
        ir_all(4'($urandom), 1'($urandom));
      end else if (pick < 20) begin
        int p;
        p = $urandom_range(0, NPORT - 1);
        goto_rti();
        port_ready_i[p] = 1'b0;
        idle($urandom_range(0, 3));
        link_set(NPORT'($urandom));
        port_ready_i[p] = 1'b1;
      end else begin
        tick($urandom_range(0, 3) == 0, 1'($urandom));
      end
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    n_lost = 0;
    n_refused = 0;
    n_links = 0;
    tms_i = 1'b1;
    tdi_i = 1'b0;
    port_ready_i = '0;
    for (int p = 0; p < NPORT; p++) m_cnt[p] = 0;
    m_level = '0;
    rst_ni  = 1'b0;
    trst_ni = 1'b0;
    model_reset();
    #(TCK_Q * 4);
    trst_ni = 1'b1;
    rst_ni = 1'b1;
    port_ready_i = '1;
    for (int i = 0; i < 4; i++) tick(1'b1, 1'b0);
    if (port_trst_no !== '0) fail("port trst released while the host is in test-logic-reset");
    idle(3);
    if (link_tck !== '0) fail("a port linked after reset");
    prime_bridge();

    $display("tb_hub_link: case_subsets at %0t", $time);
    case_subsets();
    $display("tb_hub_link: case_other_states at %0t", $time);
    case_other_states();
    $display("tb_hub_link: case_tlr_tms at %0t", $time);
    case_tlr_tms();
    $display("tb_hub_link: case_trst at %0t", $time);
    case_trst();
    goto_rti();
    $display("tb_hub_link: case_short_pulse at %0t", $time);
    case_short_pulse();
    $display("tb_hub_link: case_stopped_pulse at %0t", $time);
    case_stopped_pulse();
    $display("tb_hub_link: case_refused at %0t", $time);
    case_refused();
    $display("tb_hub_link: case_update_meets_fall at %0t", $time);
    case_update_meets_fall();
    $display("tb_hub_link: case_random at %0t", $time);
    case_random(4000);
    goto_rti();
    $display("tb_hub_link: case_subsets at %0t", $time);
    case_subsets();

    $display("tb_hub_link: %0d edge checks, %0d link changes, %0d losses, %0d refusals", checks,
             n_links, n_lost, n_refused);
    if (n_lost == 0 || n_refused == 0) fail("random part raised no loss or refusal");
    if (errors == 0) $display("tb_hub_link: PASS");
    else $display("tb_hub_link: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
