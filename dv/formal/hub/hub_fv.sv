// assertions of the task, one bit each as numbered in the checker
`ifndef HUB_CHECK
`define HUB_CHECK 12'hFFF
`endif
`ifndef HUB_BOUND
`define HUB_BOUND 12
`endif
`ifndef HUB_COVER_SET
`define HUB_COVER_SET 3'b111
`endif

module hub_fv
  import cmb_hub_pkg::*;
#(
    localparam cmb_hub_cfg_t CFG = HUB_CFG_SMALL,
    localparam int unsigned NENG = CFG.neng,
    localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild,
    localparam int unsigned FUSE_ADDR_W = $clog2(CFG.fuse_words)
) (
    input logic clk_free,
    input logic tck_free,
    input logic rst_free,
    input logic trst_free,

    input logic             tms_free,
    input logic             tdi_free,
    input logic [NPORT-1:0] port_tdo_free,
    input logic [NPORT-1:0] port_ready_free,

    input logic        psel_free,
    input logic        penable_free,
    input logic        pwrite_free,
    input logic [15:0] paddr_free,
    input logic [31:0] pwdata_free,
    input logic [ 3:0] pstrb_free,

    input logic [NENG-1:0][31:0] eng_prdata_free,
    input logic [NENG-1:0]       eng_pready_free,
    input logic [NENG-1:0]       eng_pslverr_free,
    input logic [NENG-1:0]       eng_rst_free,

    input logic [NENG-1:0]                  eng_fuse_req_free,
    input logic [NENG-1:0][MACRO_IDX_W-1:0] eng_fuse_addr_free,

    input logic        fuse_rd_ack_free,
    input logic [31:0] fuse_rd_data_free,
    input logic        fuse_rd_err_free,
    input logic        fuse_pg_ack_free,
    input logic        fuse_pg_err_free
);

  logic clk_i;
  logic tck_i;
  logic rst_ni = 1'b0;
  logic trst_ni;
  logic tms_i = 1'b0;
  logic tdi_i = 1'b0;
  logic tdo;
  logic tdo_oe;

  logic [NPORT-1:0] port_tms;
  logic [NPORT-1:0] port_tdi;
  logic [NPORT-1:0] port_tdo_i;
  logic [NPORT-1:0] port_trst_n;
  logic [NPORT-1:0] port_ready_i;

  logic        psel_i;
  logic        penable_i;
  logic        pwrite_i;
  logic [15:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [ 3:0] pstrb_i;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic [      NENG-1:0]       eng_psel;
  logic                        eng_penable;
  logic                        eng_pwrite;
  logic [ENG_ADDR_W-1:0]       eng_paddr;
  logic [          31:0]       eng_pwdata;
  logic [           3:0]       eng_pstrb;
  logic [           2:0]       eng_pprot;
  logic [      NENG-1:0][31:0] eng_prdata_i;
  logic [      NENG-1:0]       eng_pready_i;
  logic [      NENG-1:0]       eng_pslverr_i;
  logic [      NENG-1:0]       eng_rst_ni;

  logic [NENG-1:0]                  eng_fuse_req_i;
  logic [NENG-1:0][MACRO_IDX_W-1:0] eng_fuse_addr_i;
  logic [NENG-1:0]                  eng_fuse_ack;
  logic [NENG-1:0][           31:0] eng_fuse_data;
  logic [NENG-1:0]                  eng_fuse_err;

  logic                   fuse_rd_req;
  logic [FUSE_ADDR_W-1:0] fuse_rd_addr;
  logic                   fuse_rd_ack_i;
  logic                   fuse_pg_req;
  logic [FUSE_ADDR_W-1:0] fuse_pg_addr;
  logic [           31:0] fuse_pg_data;
  logic                   fuse_pg_ack_i;

  logic repair_ready;
  logic irq;
  logic hub_err;

`ifdef HUB_LINK
  // test side alone: the repair side stays in reset with its clock stopped
  logic started = 1'b0;

  assign clk_i = 1'b0;
  assign tck_i = tck_free;
  assign trst_ni = started && trst_free;

  always_ff @(posedge tck_i) started <= 1'b1;

  // the host drives tms and tdi on the falling edge, power good changes at any time
  always_ff @(negedge tck_i) begin
    tms_i <= tms_free;
    tdi_i <= tdi_free;
  end

  assign port_tdo_i   = port_tdo_free;
  assign port_ready_i = port_ready_free;
  assign psel_i       = 1'b0;
  assign penable_i    = 1'b0;
  assign pwrite_i     = 1'b0;
  assign paddr_i      = '0;
  assign pwdata_i     = '0;
  assign pstrb_i      = '0;
  assign eng_rst_ni   = '0;
  assign eng_fuse_req_i = '0;
  assign eng_fuse_addr_i = '0;
  assign fuse_rd_ack_i = 1'b0;
  assign fuse_pg_ack_i = 1'b0;
`else
  // repair side alone: the tap stays in reset
  assign clk_i = clk_free;
  assign tck_i = 1'b0;
  assign trst_ni = 1'b0;

  always_ff @(posedge clk_i) rst_ni <= rst_free;

  assign port_tdo_i   = '0;
  assign port_ready_i = '0;
  assign psel_i       = psel_free;
  assign penable_i    = penable_free;
  assign pwrite_i     = pwrite_free;
  assign paddr_i      = paddr_free;
  assign pwdata_i     = pwdata_free;
  assign pstrb_i      = pstrb_free;
  assign eng_rst_ni   = eng_rst_free;
  assign eng_fuse_req_i = eng_fuse_req_free;
  assign eng_fuse_addr_i = eng_fuse_addr_free;
  assign fuse_rd_ack_i = fuse_rd_ack_free;
  assign fuse_pg_ack_i = fuse_pg_ack_free;
`endif

  assign eng_prdata_i  = eng_prdata_free;
  assign eng_pready_i  = eng_pready_free;
  assign eng_pslverr_i = eng_pslverr_free;

  cmb_hub_top_small u_small (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .port_tms_o     (port_tms),
      .port_tdi_o     (port_tdi),
      .port_tdo_i     (port_tdo_i),
      .port_trst_no   (port_trst_n),
      .port_ready_i   (port_ready_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (3'b0),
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
      .eng_prdata_i   (eng_prdata_i),
      .eng_pready_i   (eng_pready_i),
      .eng_pslverr_i  (eng_pslverr_i),
      .eng_rst_ni     (eng_rst_ni),
      .eng_fuse_req_i (eng_fuse_req_i),
      .eng_fuse_addr_i(eng_fuse_addr_i),
      .eng_fuse_ack_o (eng_fuse_ack),
      .eng_fuse_data_o(eng_fuse_data),
      .eng_fuse_err_o (eng_fuse_err),
      .fuse_rd_req_o  (fuse_rd_req),
      .fuse_rd_addr_o (fuse_rd_addr),
      .fuse_rd_ack_i  (fuse_rd_ack_i),
      .fuse_rd_data_i (fuse_rd_data_free),
      .fuse_rd_err_i  (fuse_rd_err_free),
      .fuse_pg_req_o  (fuse_pg_req),
      .fuse_pg_addr_o (fuse_pg_addr),
      .fuse_pg_data_o (fuse_pg_data),
      .fuse_pg_ack_i  (fuse_pg_ack_i),
      .fuse_pg_err_i  (fuse_pg_err_free),
      .repair_ready_o (repair_ready),
      .irq_o          (irq),
      .hub_err_o      (hub_err)
  );

  bind cmb_hub_top cmb_hub_props #(
      .CFG        (CFG),
      .SERVE_BOUND(`HUB_BOUND),
      .CHECK      (`HUB_CHECK),
      .COVER      (`HUB_COVER_SET)
  ) u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tck_i            (tck_i),
      .trst_ni          (trst_ni),
      .tms_i            (tms_i),
      .port_tms_o       (port_tms_o),
      .port_trst_no     (port_trst_no),
      .host_state       (u_access.u_tap.state_q),
      .host_rti         (host_rti),
      .host_tlr         (host_tlr),
      .active           (u_link.active),
      .ready_level      (u_link.ready_level),
      .ready_sampled    (u_link.ready_sampled),
      .fuse_rd_req_o    (fuse_rd_req_o),
      .fuse_rd_addr_o   (fuse_rd_addr_o),
      .fuse_rd_ack_i    (fuse_rd_ack_i),
      .fuse_rd_data_i   (fuse_rd_data_i),
      .fuse_rd_err_i    (fuse_rd_err_i),
      .fuse_pg_req_o    (fuse_pg_req_o),
      .fuse_pg_addr_o   (fuse_pg_addr_o),
      .fuse_pg_data_o   (fuse_pg_data_o),
      .fuse_pg_ack_i    (fuse_pg_ack_i),
      .collect_store_req(store_req[USER_COLLECT]),
      .collect_store_gnt(store_gnt[USER_COLLECT]),
      .held             (held),
      .repair_ready_o   (repair_ready_o),
      .eng_rst_ni       (eng_rst_ni),
      .eng_fuse_req_i   (eng_fuse_req_i),
      .eng_fuse_ack_o   (eng_fuse_ack_o),
      .eng_psel_o       (eng_psel_o),
      .eng_penable_o    (eng_penable_o)
  );

`ifndef HUB_LINK
  // previous cycle of the requesters
  logic        psel_q = 1'b0;
  logic        penable_q;
  logic        pready_q;
  logic        pwrite_q;
  logic [15:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;

  logic [NENG-1:0]                  req_q = '0;
  logic [NENG-1:0]                  ack_q = '0;
  logic [NENG-1:0]                  eng_rst_q = '0;
  logic [NENG-1:0][MACRO_IDX_W-1:0] addr_q;

  always_ff @(posedge clk_i) begin
    psel_q    <= psel_i;
    penable_q <= penable_i;
    pready_q  <= pready;
    pwrite_q  <= pwrite_i;
    paddr_q   <= paddr_i;
    pwdata_q  <= pwdata_i;
    pstrb_q   <= pstrb_i;
    req_q     <= eng_fuse_req_i;
    ack_q     <= eng_fuse_ack;
    eng_rst_q <= eng_rst_ni;
    addr_q    <= eng_fuse_addr_i;
  end

  always_comb begin
    // apb requester
    assume (!penable_i || psel_i);
    if (!psel_q || (penable_q && pready_q)) assume (!penable_i);
    if (psel_q && !(penable_q && pready_q)) begin
      assume (psel_i && penable_i && pwrite_i == pwrite_q && paddr_i == paddr_q &&
              pwdata_i == pwdata_q && pstrb_i == pstrb_q);
    end

    // engine slaves: an engine in reset never answers
    for (int unsigned e = 0; e < NENG; e++) begin
      if (!eng_rst_ni[e]) assume (!eng_pready_free[e]);
    end

    // engine fuse requesters: held with their macro until the acknowledge, then dropped
    for (int unsigned e = 0; e < NENG; e++) begin
      if (req_q[e] && !ack_q[e] && eng_rst_q[e] && eng_rst_ni[e]) begin
        assume (eng_fuse_req_i[e] && eng_fuse_addr_i[e] == addr_q[e]);
      end
      if (ack_q[e] && eng_rst_ni[e]) assume (!eng_fuse_req_i[e]);
    end

    // fuse array: acknowledges only a request
    if (!fuse_rd_req) assume (!fuse_rd_ack_i);
    if (!fuse_pg_req) assume (!fuse_pg_ack_i);
  end
`endif

endmodule
