module cmb_lbist_access
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type bus_req_t = cmb_pkg::cmb_bus_req_t,
    parameter type bus_rsp_t = cmb_pkg::cmb_bus_rsp_t,
    localparam int unsigned STATUS_W = 16
) (
    // tap pins
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // engine half
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output bus_req_t                bus_req_o,
    input  logic                    bus_ack_i,
    input  bus_rsp_t                bus_rsp_i,
    input  logic     [STATUS_W-1:0] status_word_i
);

  localparam logic [3:0] IR_LBIST_IJTAG = 4'b0110;
  localparam int unsigned SNAP_LSB = 3;
  localparam int unsigned SNAP_MSB = 12;
  localparam int unsigned SNAP_VALID_BIT = 13;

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
  logic                busy;
  logic                acc_err;
  logic [         9:0] last_addr;
  logic [        31:0] rdata;
  logic                target_ready;
  logic [STATUS_W-1:0] status_seg;
  logic [        43:0] access_seg;

  cmb_tap #(
      .IDCODE  (CFG.idcode),
      .IJTAG_IR(IR_LBIST_IJTAG)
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

  // status snapshot
  // The bridge's own snapshot carries bits 10:3 only, so the ten bits of this block cross in a
  // four-phase handshake of their own. After rst_ni the engine half loads again only once it
  // has seen the request low, and the TCK half drops a pending request while target-ready is
  // low, so a reset never changes the hold register under a copy and never stalls the loop.
  logic                     snap_req_q;
  logic                     snap_valid_q;
  logic [SNAP_MSB:SNAP_LSB] snap_q;
  logic                     snap_ack_sync;
  logic                     eng_req_sync;
  logic                     eng_armed_q;
  logic                     eng_ack_q;
  logic [SNAP_MSB:SNAP_LSB] eng_hold_q;
  logic                     eng_load;

  // the acknowledge resets high so that a request waits for it to be seen low
  cmb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_sync_snap_ack (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (eng_ack_q),
      .q_o   (snap_ack_sync)
  );

  // the request resets high so that the engine half arms only on a request seen low
  cmb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_sync_snap_req (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (snap_req_q),
      .q_o   (eng_req_sync)
  );

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      snap_req_q   <= 1'b0;
      snap_valid_q <= 1'b0;
      snap_q       <= '0;
    end else if (!target_ready) begin
      snap_req_q <= 1'b0;
    end else if (snap_req_q && snap_ack_sync) begin
      snap_req_q   <= 1'b0;
      snap_valid_q <= 1'b1;
      snap_q       <= eng_hold_q;
    end else if (!snap_req_q && !snap_ack_sync) begin
      snap_req_q <= 1'b1;
    end
  end

  assign eng_load = eng_req_sync & eng_armed_q & ~eng_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_armed_q <= 1'b0;
      eng_ack_q   <= 1'b0;
    end else begin
      if (eng_load) eng_armed_q <= 1'b0;
      else if (!eng_req_sync) eng_armed_q <= 1'b1;
      if (eng_load) eng_ack_q <= 1'b1;
      else if (!eng_req_sync) eng_ack_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eng_load) eng_hold_q <= status_word_i[SNAP_MSB:SNAP_LSB];
  end

  // status segment
  always_comb begin
    status_seg                    = '0;
    status_seg[0]                 = busy;
    status_seg[1]                 = target_ready;
    status_seg[2]                 = acc_err;
    status_seg[SNAP_MSB:SNAP_LSB] = snap_q;
    status_seg[SNAP_VALID_BIT]    = snap_valid_q;
  end

  assign access_seg = {rdata, last_addr, acc_err, busy};

  cmb_lbist_ijtag u_ijtag (
      .tck_i    (tck_i),
      .trst_ni  (trst_ni),
      .sel_i    (ijtag_sel),
      .tlr_i    (tlr),
      .capture_i(capture_dr),
      .shift_i  (shift_dr),
      .update_i (update_dr),
      .tdi_i    (tdi_i),
      .tdo_o    (ijtag_tdo),
      .status_i (status_seg),
      .access_i (access_seg),
      .launch_o (launch),
      .write_o  (launch_write),
      .addr_o   (launch_addr),
      .wdata_o  (launch_wdata)
  );

  // the bridge's status copy and diagnostic port are unused, their inputs tied to zero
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
      .status_o      (),
      .diag_req_i    (1'b0),
      .diag_pending_o(),
      .diag_o        (),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bus_req_o     (bus_req_o),
      .bus_ack_i     (bus_ack_i),
      .bus_rsp_i     (bus_rsp_i),
      .status_word_i ('0),
      .diag_word_i   ('0)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   status_word_i[STATUS_W-1:SNAP_MSB+1] == '0 && status_word_i[SNAP_LSB-1:0] == '0);
  assert property (@(posedge tck_i) disable iff (!trst_ni) snap_req_q && snap_ack_sync |-> $stable(
      eng_hold_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_ack_q |=> !eng_ack_q || $stable(
      eng_hold_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_load |-> eng_armed_q && !eng_ack_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(eng_armed_q && eng_ack_q));
  assert property (@(posedge tck_i) disable iff (!trst_ni) $rose(
      snap_req_q
  ) |-> $past(
      target_ready
  ));
`endif

endmodule
