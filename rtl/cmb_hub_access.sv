module cmb_hub_access
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type bus_req_t = cmb_pkg::cmb_bus_req_t,
    parameter type bus_rsp_t = cmb_pkg::cmb_bus_rsp_t,
    localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild,
    localparam int unsigned STATUS_W = 16
) (
    // host tap
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // link network
    output logic             host_rti_o,
    output logic             host_tlr_o,
    output logic             net_capture_o,
    output logic             net_update_o,
    output logic [NPORT-1:0] net_link_o,
    input  logic [NPORT-1:0] link_i,
    input  logic             link_lost_i,
    input  logic             link_refused_i,

    // engine half
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output bus_req_t                bus_req_o,
    input  logic                    bus_ack_i,
    input  bus_rsp_t                bus_rsp_i,
    input  logic     [STATUS_W-1:0] status_word_i
);

  localparam int unsigned SNAP_LSB = 3;
  localparam int unsigned SNAP_MSB = 10;
  localparam int unsigned RSVD_LSB = 8;
  localparam int unsigned LINK_LOST_BIT = 11;
  localparam int unsigned SNAP_VALID_BIT = 12;
  localparam int unsigned LINK_REFUSED_BIT = 13;

  logic                hubnet_sel;
  logic                tlr;
  logic                capture_dr;
  logic                shift_dr;
  logic                update_dr;
  logic                hubnet_tdo;
  logic                launch;
  logic                launch_write;
  logic [         9:0] launch_addr;
  logic [        31:0] launch_wdata;
  logic                busy;
  logic                acc_err;
  logic [         9:0] last_addr;
  logic [        31:0] rdata;
  logic                target_ready;
  logic [STATUS_W-1:0] bridge_status;
  logic [STATUS_W-1:0] status_seg;
  logic [        43:0] access_seg;

  cmb_tap #(
      .IDCODE  (CFG.idcode),
      .IJTAG_IR(IR_HUBNET)
  ) u_tap (
      .tck_i       (tck_i),
      .trst_ni     (trst_ni),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .tdo_o       (tdo_o),
      .tdo_oe_o    (tdo_oe_o),
      .ijtag_sel_o (hubnet_sel),
      .tlr_o       (tlr),
      .capture_dr_o(capture_dr),
      .shift_dr_o  (shift_dr),
      .update_dr_o (update_dr),
      .ijtag_tdo_i (hubnet_tdo),
      .rti_o       (host_rti_o),
      .tlr_reg_o   (host_tlr_o)
  );

  // status segment
  always_comb begin
    status_seg                    = '0;
    status_seg[0]                 = busy;
    status_seg[1]                 = target_ready;
    status_seg[2]                 = acc_err;
    status_seg[SNAP_MSB:SNAP_LSB] = bridge_status[SNAP_MSB:SNAP_LSB];
    status_seg[LINK_LOST_BIT]     = link_lost_i;
    status_seg[SNAP_VALID_BIT]    = bridge_status[SNAP_VALID_BIT];
    status_seg[LINK_REFUSED_BIT]  = link_refused_i;
  end

  assign access_seg = {rdata, last_addr, acc_err, busy};

  cmb_hub_net #(
      .CFG(CFG)
  ) u_net (
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .sel_i         (hubnet_sel),
      .tlr_i         (tlr),
      .capture_i     (capture_dr),
      .shift_i       (shift_dr),
      .update_i      (update_dr),
      .tdi_i         (tdi_i),
      .tdo_o         (hubnet_tdo),
      .link_i        (link_i),
      .status_i      (status_seg),
      .access_i      (access_seg),
      .link_update_o (net_update_o),
      .link_o        (net_link_o),
      .status_shown_o(net_capture_o),
      .launch_o      (launch),
      .write_o       (launch_write),
      .addr_o        (launch_addr),
      .wdata_o       (launch_wdata)
  );

  // the diagnostic port of the bridge is not used by the hub
  cmb_bridge u_bridge (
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
      .diag_req_i    (1'b0),
      .diag_pending_o(),
      .diag_o        (),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bus_req_o     (bus_req_o),
      .bus_ack_i     (bus_ack_i),
      .bus_rsp_i     (bus_rsp_i),
      .status_word_i (status_word_i),
      .diag_word_i   ('0)
  );

`ifndef SYNTHESIS
  // the register file leaves the reserved snapshot bits at zero
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_word_i[SNAP_MSB:RSVD_LSB] == '0);
`endif

endmodule
