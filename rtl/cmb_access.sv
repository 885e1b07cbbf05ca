module cmb_access #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT
) (
    // tap pins
    input  logic                                          tck_i,
    input  logic                                          trst_ni,
    input  logic                                          tms_i,
    input  logic                                          tdi_i,
    output logic                                          tdo_o,
    output logic                                          tdo_oe_o,
    // engine half
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    output cmb_pkg::cmb_bus_req_t                         bus_req_o,
    input  logic                                          bus_ack_i,
    input  cmb_pkg::cmb_bus_rsp_t                         bus_rsp_i,
    input  logic                  [cmb_pkg::STATUS_W-1:0] status_word_i,
    input  logic                  [  cmb_pkg::DIAG_W-1:0] diag_word_i
);

  import cmb_pkg::*;

  logic                ijtag_sel;
  logic                tlr;
  logic                capture_dr;
  logic                shift_dr;
  logic                update_dr;
  logic                ijtag_tdo;
  logic                launch;
  logic                launch_write;
  logic [         9:0] launch_addr;
  logic [        31:0] launch_wdata;
  logic                diag_req;
  logic                busy;
  logic                acc_err;
  logic [         9:0] last_addr;
  logic [        31:0] rdata;
  logic                target_ready;
  logic [STATUS_W-1:0] bridge_status;
  logic                diag_pending;
  logic [  DIAG_W-1:0] diag_word;
  logic [STATUS_W-1:0] status_seg;
  logic [        43:0] access_seg;

  cmb_tap #(
      .CFG(CFG)
  ) u_tap (
      .tck_i       (tck_i),
      .trst_ni     (trst_ni),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .tdo_o       (tdo_o),
      .tdo_oe_o    (tdo_oe_o),
      .ijtag_sel_o (ijtag_sel),
      .tlr_o       (tlr),
      .capture_dr_o(capture_dr),
      .shift_dr_o  (shift_dr),
      .update_dr_o (update_dr),
      .ijtag_tdo_i (ijtag_tdo),
      .rti_o       (),
      .tlr_reg_o   ()
  );

  // status segment
  always_comb begin
    status_seg = bridge_status;
    status_seg[0] = busy;
    status_seg[1] = target_ready;
    status_seg[2] = acc_err;
    status_seg[11] = diag_pending;
  end

  assign access_seg = {rdata, last_addr, acc_err, busy};

  cmb_ijtag u_ijtag (
      .tck_i     (tck_i),
      .trst_ni   (trst_ni),
      .sel_i     (ijtag_sel),
      .tlr_i     (tlr),
      .capture_i (capture_dr),
      .shift_i   (shift_dr),
      .update_i  (update_dr),
      .tdi_i     (tdi_i),
      .tdo_o     (ijtag_tdo),
      .status_i  (status_seg),
      .access_i  (access_seg),
      .diag_i    (diag_word),
      .launch_o  (launch),
      .write_o   (launch_write),
      .addr_o    (launch_addr),
      .wdata_o   (launch_wdata),
      .diag_req_o(diag_req)
  );

  cmb_bridge #(
      .CFG(CFG)
  ) u_bridge (
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .launch_i      (launch),
      .write_i       (launch_write),
      .addr_i        (launch_addr),
      .wdata_i       (launch_wdata),
      .busy_o        (busy),
      .acc_err_o     (acc_err),
      .last_addr_o   (last_addr),
      .rdata_o       (rdata),
      .target_ready_o(target_ready),
      .status_o      (bridge_status),
      .diag_req_i    (diag_req),
      .diag_pending_o(diag_pending),
      .diag_o        (diag_word),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bus_req_o     (bus_req_o),
      .bus_ack_i     (bus_ack_i),
      .bus_rsp_i     (bus_rsp_i),
      .status_word_i (status_word_i),
      .diag_word_i   (diag_word_i)
  );

endmodule
