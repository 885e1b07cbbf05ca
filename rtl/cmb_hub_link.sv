module cmb_hub_link
  import cmb_hub_pkg::*;
#(
    parameter  cmb_hub_cfg_t CFG   = HUB_CFG_DEFAULT,
    localparam int unsigned  NPORT = 2 * CFG.neng + CFG.nchild
) (
    input logic tck_i,
    input logic trst_ni,
    input logic tms_i,

    // host access
    input  logic             hub_tdo_i,
    input  logic             host_rti_i,
    input  logic             host_tlr_i,
    input  logic             net_capture_i,
    input  logic             net_update_i,
    input  logic [NPORT-1:0] net_link_i,
    output logic             tdo_o,

    // link ports
    output logic [NPORT-1:0] port_tms_o,
    output logic [NPORT-1:0] port_tdi_o,
    input  logic [NPORT-1:0] port_tdo_i,
    output logic [NPORT-1:0] port_trst_no,
    input  logic [NPORT-1:0] port_ready_i,

    // link state and flags
    output logic [NPORT-1:0] link_o,
    output logic [NPORT-1:0] link_copy_o,
    output logic             lost_flag_o,
    output logic             refused_flag_o,
    output logic             lost_event_o,
    output logic             refused_event_o
);

  // power good
  logic [NPORT-1:0] ready_level;
  logic [NPORT-1:0] ready_sampled;

  cmb_hub_rsync #(
      .WIDTH(NPORT)
  ) u_rsync (
      .tck_i    (tck_i),
      .trst_ni  (trst_ni),
      .ready_i  (port_ready_i),
      .level_o  (ready_level),
      .sampled_o(ready_sampled)
  );

  // links, pending and in effect
  logic [NPORT-1:0] pending_q;
  logic [NPORT-1:0] linked_q;
  logic [NPORT-1:0] pending_d;
  logic [NPORT-1:0] linked_d;
  logic [NPORT-1:0] dropped;
  logic [NPORT-1:0] lost;
  logic [NPORT-1:0] refused;

  // The sampled power good shows a fall one edge late. A port found fallen now had lost power
  // good before the last edge, so the event is the one that edge would have raised: a loss if
  // the port was linked, a refusal if the edge was in run-test/idle and would have linked it.
  logic [NPORT-1:0] sampled_past_q;
  logic [NPORT-1:0] would_lose_q;
  logic [NPORT-1:0] would_refuse_q;
  logic [NPORT-1:0] fallen;

  assign fallen = sampled_past_q & ~ready_sampled;

  always_comb begin
    pending_d = net_update_i ? net_link_i : pending_q;
    linked_d  = linked_q;
    refused   = fallen & would_refuse_q;

    if (host_rti_i) begin
      refused   = refused | (pending_q & ~linked_q & ~ready_sampled);
      pending_d = pending_q & ready_sampled;
      linked_d  = pending_q & ready_sampled;
    end

    // A port without power good is parked and its request dropped. A request written at this
    // edge is newer than the loss, so it stays.
    dropped  = linked_q & ~ready_sampled;
    lost     = fallen & would_lose_q;
    linked_d = linked_d & ~dropped;
    if (!net_update_i) pending_d = pending_d & ~dropped;
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      pending_q <= '0;
      linked_q  <= '0;
    end else if (host_tlr_i) begin
      pending_q <= '0;
      linked_q  <= '0;
    end else begin
      pending_q <= pending_d;
      linked_q  <= linked_d;
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      sampled_past_q <= '0;
      would_lose_q   <= '0;
      would_refuse_q <= '0;
    end else begin
      sampled_past_q <= ready_sampled;
      would_lose_q   <= host_tlr_i ? '0 : linked_q;
      would_refuse_q <= host_rti_i ? pending_q & ~linked_q : '0;
    end
  end

  // flags, cleared after the capture that shows them
  logic lost_flag_q;
  logic refused_flag_q;
  logic lost_pulse_q;
  logic refused_pulse_q;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      lost_flag_q    <= 1'b0;
      refused_flag_q <= 1'b0;
    end else if (host_tlr_i) begin
      lost_flag_q    <= 1'b0;
      refused_flag_q <= 1'b0;
    end else begin
      lost_flag_q    <= (lost_flag_q & ~net_capture_i) | (|lost);
      refused_flag_q <= (refused_flag_q & ~net_capture_i) | (|refused);
    end
  end

  // Each event crosses into clk_i as a pulse of at least one TCK period, not as a toggle. A
  // toggle would have to survive trst_ni, and its reset would otherwise read as an event.
  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      lost_pulse_q    <= 1'b0;
      refused_pulse_q <= 1'b0;
    end else begin
      lost_pulse_q    <= |lost;
      refused_pulse_q <= |refused;
    end
  end

  // port reset
  // Released at the falling edge after the host leaves test-logic-reset. The and of flops
  // never glitches, because the two host terms change on opposite edges.
  logic release_q;
  logic host_trst_n;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) release_q <= 1'b0;
    else release_q <= ~host_tlr_i;
  end

  assign host_trst_n  = ~host_tlr_i & release_q;
  assign port_trst_no = {NPORT{host_trst_n}} & ready_level;

  // The links cross into clk_i from a flop. It is loaded on the rising edge, half a period after
  // the falling edge that moves linked_q and ready_sampled, whose and can glitch at that edge.
  logic [NPORT-1:0] link_copy_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) link_copy_q <= '0;
    else link_copy_q <= linked_q & ready_sampled;
  end

  // ports in the path, parked at once while power good is low
  logic [NPORT-1:0] active;
  logic [  NPORT:0] path;

  assign active     = linked_q & ready_level;
  assign port_tms_o = {NPORT{tms_i}} & active;

  // plain mux chain, no flop
  assign path[0]    = hub_tdo_i;
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    assign port_tdi_o[p] = path[p];
    assign path[p+1]     = active[p] ? port_tdo_i[p] : path[p];
  end

  assign tdo_o           = path[NPORT];
  // a port whose loss is sampled but not yet applied no longer counts as linked
  assign link_o          = linked_q & ready_sampled;
  assign link_copy_o     = link_copy_q;
  assign lost_flag_o     = lost_flag_q;
  assign refused_flag_o  = refused_flag_q;
  assign lost_event_o    = lost_pulse_q;
  assign refused_event_o = refused_pulse_q;

`ifndef SYNTHESIS
  // checks of the past start one edge after trst_ni, which may fall and rise between edges
  logic             check_q;
  logic [NPORT-1:0] linked_past_q;
  logic [NPORT-1:0] joined;
  logic [NPORT-1:0] left;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      check_q       <= 1'b0;
      linked_past_q <= '0;
    end else begin
      check_q       <= 1'b1;
      linked_past_q <= linked_q;
    end
  end

  // a port joins only in run-test/idle and leaves only there, on a reset or on a loss
  assign joined = linked_q & ~linked_past_q;
  assign left   = ~linked_q & linked_past_q;

  assert property (@(negedge tck_i) disable iff (!trst_ni) check_q && joined != '0 |-> $past(
      host_rti_i
  ));
  assert property (@(negedge tck_i) disable iff (!trst_ni) check_q && left != '0 |-> $past(
      host_rti_i
  ) || $past(
      host_tlr_i
  ) || (left & $past(
      ready_sampled
  )) == '0);
  assert property (@(negedge tck_i) disable iff (!trst_ni) host_tlr_i |=> linked_q == '0 && pending_q == '0);
  assert property (@(posedge tck_i) (port_tms_o & ~active) == '0);
  assert property (@(posedge tck_i) !trst_ni || host_tlr_i |-> port_trst_no == '0);
  assert property (@(posedge tck_i) (port_trst_no & ~ready_level) == '0);
  // after an edge in run-test/idle the request and the links agree
  assert property (@(negedge tck_i) disable iff (!trst_ni) check_q && $past(
      host_rti_i
  ) |-> linked_q == pending_q);
`endif

endmodule
