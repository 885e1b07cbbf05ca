module cmb_hub_top_small
  import cmb_hub_pkg::*;
#(
    localparam cmb_hub_cfg_t CFG = HUB_CFG_SMALL,
    localparam int unsigned NENG = CFG.neng,
    localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild,
    localparam int unsigned FUSE_ADDR_W = $clog2(CFG.fuse_words)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,

    // host tap
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // link ports
    output logic [NPORT-1:0] port_tms_o,
    output logic [NPORT-1:0] port_tdi_o,
    input  logic [NPORT-1:0] port_tdo_i,
    output logic [NPORT-1:0] port_trst_no,
    input  logic [NPORT-1:0] port_ready_i,

    // apb slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // engine bus
    output logic [      NENG-1:0]       eng_psel_o,
    output logic                        eng_penable_o,
    output logic                        eng_pwrite_o,
    output logic [ENG_ADDR_W-1:0]       eng_paddr_o,
    output logic [          31:0]       eng_pwdata_o,
    output logic [           3:0]       eng_pstrb_o,
    output logic [           2:0]       eng_pprot_o,
    input  logic [      NENG-1:0][31:0] eng_prdata_i,
    input  logic [      NENG-1:0]       eng_pready_i,
    input  logic [      NENG-1:0]       eng_pslverr_i,
    input  logic [      NENG-1:0]       eng_rst_ni,

    // engine fuse ports
    input  logic [NENG-1:0]                  eng_fuse_req_i,
    input  logic [NENG-1:0][MACRO_IDX_W-1:0] eng_fuse_addr_i,
    output logic [NENG-1:0]                  eng_fuse_ack_o,
    output logic [NENG-1:0][           31:0] eng_fuse_data_o,
    output logic [NENG-1:0]                  eng_fuse_err_o,

    // fuse array
    output logic                   fuse_rd_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr_o,
    input  logic                   fuse_rd_ack_i,
    input  logic [           31:0] fuse_rd_data_i,
    input  logic                   fuse_rd_err_i,
    output logic                   fuse_pg_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_pg_addr_o,
    output logic [           31:0] fuse_pg_data_o,
    input  logic                   fuse_pg_ack_i,
    input  logic                   fuse_pg_err_i,

    // results
    output logic repair_ready_o,
    output logic irq_o,
    output logic hub_err_o
);

  cmb_hub_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (tdo_oe_o),
      .port_tms_o     (port_tms_o),
      .port_tdi_o     (port_tdi_o),
      .port_tdo_i     (port_tdo_i),
      .port_trst_no   (port_trst_no),
      .port_ready_i   (port_ready_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .eng_psel_o     (eng_psel_o),
      .eng_penable_o  (eng_penable_o),
      .eng_pwrite_o   (eng_pwrite_o),
      .eng_paddr_o    (eng_paddr_o),
      .eng_pwdata_o   (eng_pwdata_o),
      .eng_pstrb_o    (eng_pstrb_o),
      .eng_pprot_o    (eng_pprot_o),
      .eng_prdata_i   (eng_prdata_i),
      .eng_pready_i   (eng_pready_i),
      .eng_pslverr_i  (eng_pslverr_i),
      .eng_rst_ni     (eng_rst_ni),
      .eng_fuse_req_i (eng_fuse_req_i),
      .eng_fuse_addr_i(eng_fuse_addr_i),
      .eng_fuse_ack_o (eng_fuse_ack_o),
      .eng_fuse_data_o(eng_fuse_data_o),
      .eng_fuse_err_o (eng_fuse_err_o),
      .fuse_rd_req_o  (fuse_rd_req_o),
      .fuse_rd_addr_o (fuse_rd_addr_o),
      .fuse_rd_ack_i  (fuse_rd_ack_i),
      .fuse_rd_data_i (fuse_rd_data_i),
      .fuse_rd_err_i  (fuse_rd_err_i),
      .fuse_pg_req_o  (fuse_pg_req_o),
      .fuse_pg_addr_o (fuse_pg_addr_o),
      .fuse_pg_data_o (fuse_pg_data_o),
      .fuse_pg_ack_i  (fuse_pg_ack_i),
      .fuse_pg_err_i  (fuse_pg_err_i),
      .repair_ready_o (repair_ready_o),
      .irq_o          (irq_o),
      .hub_err_o      (hub_err_o)
  );

endmodule
