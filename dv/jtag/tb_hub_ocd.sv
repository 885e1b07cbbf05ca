module tb_hub_ocd (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o
);

  import cmb_hub_pkg::*;

  localparam cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT;
  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned NPORT = nport(CFG);
  localparam int unsigned FAW = fuse_addr_w(CFG);

  // the IR lengths of the JTAG testbench
  function automatic int unsigned port_ir(int unsigned p);
    int unsigned table_ir[19] = '{4, 5, 7, 4, 3, 6, 4, 8, 4, 5, 2, 7, 4, 6, 3, 5, 4, 6, 5};
    return table_ir[p];
  endfunction

  logic [NPORT-1:0] port_tms, port_tdi, port_tdo, port_trst_n;
  logic rd_req, rd_ack, rd_err, pg_req, pg_ack, pg_err;
  logic [FAW-1:0] rd_addr, pg_addr;
  logic [31:0] rd_data, pg_data;

  cmb_hub_top #(.CFG(CFG)) u_hub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (),
      .port_tms_o     (port_tms),
      .port_tdi_o     (port_tdi),
      .port_tdo_i     (port_tdo),
      .port_trst_no   (port_trst_n),
      .port_ready_i   ('1),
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
      .repair_ready_o (),
      .irq_o          (),
      .hub_err_o      ()
  );

  cmb_hub_fuse_array #(.WORDS(CFG.fuse_words)) u_fuse (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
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

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    cmb_hub_tap_model #(
        .IR_LEN(port_ir(p)),
        .IDCODE(32'h2000_0001 | p << 12),
        .DR_LEN(1 + (7 * p) % 23)
    ) u_tap (
        .tck_i   (tck_i),
        .trst_ni (port_trst_n[p]),
        .tms_i   (port_tms[p]),
        .tdi_i   (port_tdi[p]),
        .tdo_o   (port_tdo[p]),
        .tdo_oe_o(),
        .parked_i(1'b0),
        .state_o (),
        .ir_o    (),
        .resets_o(),
        .errors_o()
    );
  end

endmodule
