module cmb_hub_net
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild,
    localparam int unsigned STATUS_W = 16,
    localparam int unsigned ACCESS_W = 44
) (
    input  logic tck_i,
    input  logic trst_ni,
    input  logic sel_i,
    input  logic tlr_i,
    input  logic capture_i,
    input  logic shift_i,
    input  logic update_i,
    input  logic tdi_i,
    output logic tdo_o,

    // capture values
    input logic [   NPORT-1:0] link_i,
    input logic [STATUS_W-1:0] status_i,
    input logic [ACCESS_W-1:0] access_i,

    // link register
    output logic             link_update_o,
    output logic [NPORT-1:0] link_o,
    output logic             status_shown_o,

    // update of the access segment
    output logic        launch_o,
    output logic        write_o,
    output logic [ 9:0] addr_o,
    output logic [31:0] wdata_o
);

  logic capture;
  logic shift;
  logic update;

  assign capture = sel_i & capture_i;
  assign shift   = sel_i & shift_i;
  assign update  = sel_i & update_i;

  // sib state, closed in test-logic-reset
  logic status_open_q;
  logic access_open_q;
  logic status_sib_q;
  logic access_sib_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      status_open_q <= 1'b0;
      access_open_q <= 1'b0;
    end else if (tlr_i) begin
      status_open_q <= 1'b0;
      access_open_q <= 1'b0;
    end else if (update) begin
      status_open_q <= status_sib_q;
      access_open_q <= access_sib_q;
    end
  end

  // chain, shifted from tdi toward tdo
  logic [ACCESS_W-1:0] access_seg_q;
  logic [STATUS_W-1:0] status_seg_q;
  logic [   NPORT-1:0] link_q;
  logic                access_out;
  logic                status_in;
  logic                status_out;

  assign access_out = access_open_q ? access_seg_q[0] : tdi_i;
  assign status_in  = access_sib_q;
  assign status_out = status_open_q ? status_seg_q[0] : status_in;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      status_sib_q <= 1'b0;
      access_sib_q <= 1'b0;
    end else if (capture) begin
      status_sib_q <= status_open_q;
      access_sib_q <= access_open_q;
    end else if (shift) begin
      status_sib_q <= status_out;
      access_sib_q <= access_out;
    end
  end

  always_ff @(posedge tck_i) begin
    if (capture) begin
      link_q       <= link_i;
      status_seg_q <= status_i;
      access_seg_q <= access_i;
    end else if (shift) begin
      link_q <= {status_sib_q, link_q[NPORT-1:1]};
      if (status_open_q) status_seg_q <= {status_in, status_seg_q[STATUS_W-1:1]};
      if (access_open_q) access_seg_q <= {tdi_i, access_seg_q[ACCESS_W-1:1]};
    end
  end

  assign tdo_o = link_q[0];

  // The flags in the status segment are cleared one falling edge after the capture that
  // loads them, and only when the segment is in the path, so a capture never drops a flag
  // that no scan shifts out.
  logic status_shown_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) status_shown_q <= 1'b0;
    else status_shown_q <= capture & status_open_q;
  end

  assign status_shown_o = status_shown_q;
  assign link_update_o  = update;
  assign link_o         = link_q;

  // the access segment acts only when its sib was already open
  assign launch_o       = update & access_open_q & access_seg_q[0];
  assign write_o        = access_seg_q[1];
  assign addr_o         = access_seg_q[11:2];
  assign wdata_o        = access_seg_q[43:12];

`ifndef SYNTHESIS
  assert property (@(posedge tck_i) disable iff (!trst_ni)
                   tlr_i |=> !status_open_q && !access_open_q);
  assert property (@(posedge tck_i) disable iff (!trst_ni) launch_o |-> !capture && !shift);
  assert property (@(posedge tck_i) disable iff (!trst_ni) update |-> $stable(link_q));
`endif

endmodule
