// verilator lint_off UNUSEDPARAM
// CFG is kept for a uniform instance interface.
module cmb_bridge #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT
) (
    // verilator lint_on UNUSEDPARAM
    // tck half
    input  logic                                          tck_i,
    input  logic                                          trst_ni,
    input  logic                                          launch_i,
    input  logic                                          write_i,
    input  logic                  [                  9:0] addr_i,
    input  logic                  [                 31:0] wdata_i,
    output logic                                          busy_o,
    output logic                                          acc_err_o,
    output logic                  [                  9:0] last_addr_o,
    output logic                  [                 31:0] rdata_o,
    output logic                                          target_ready_o,
    output logic                  [cmb_pkg::STATUS_W-1:0] status_o,
    input  logic                                          diag_req_i,
    output logic                                          diag_pending_o,
    output logic                  [  cmb_pkg::DIAG_W-1:0] diag_o,
    // engine half
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    output cmb_pkg::cmb_bus_req_t                         bus_req_o,
    input  logic                                          bus_ack_i,
    input  cmb_pkg::cmb_bus_rsp_t                         bus_rsp_i,
    // only the engine bits 10:3 are taken
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  [cmb_pkg::STATUS_W-1:0] status_word_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  [  cmb_pkg::DIAG_W-1:0] diag_word_i
);

  import cmb_pkg::*;

  localparam int unsigned SNAP_LSB = 3;
  localparam int unsigned SNAP_MSB = 10;
  localparam int unsigned SNAP_VALID_BIT = 12;
  localparam int unsigned WORD_ADDR_W = 10;

  typedef enum logic [1:0] {
    LINK_DOWN,
    LINK_WAIT,
    LINK_UP
  } link_state_e;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_ACCESS,
    ENG_HOLD
  } eng_state_e;

  // tck half state
  link_state_e                      link_q;
  logic                             link_on_q;
  logic                             req_q;
  logic                             busy_q;
  logic                             acc_err_q;
  logic                             write_q;
  logic         [  WORD_ADDR_W-1:0] addr_q;
  logic         [             31:0] wdata_q;
  logic         [             31:0] rdata_q;
  logic                             ready_seen_q;
  logic                             snap_req_q;
  logic                             snap_valid_q;
  logic         [SNAP_MSB:SNAP_LSB] status_q;
  logic                             diag_want_q;
  logic                             diag_req_q;
  logic         [       DIAG_W-1:0] diag_q;

  // engine half state
  eng_state_e                       eng_state_q;
  logic                             eng_armed_q;
  logic                             eng_ready_q;
  logic                             eng_seen_q;
  logic                             eng_ack_q;
  logic                             eng_valid_q;
  logic                             eng_write_q;
  logic         [   REG_ADDR_W-1:0] eng_addr_q;
  logic         [             31:0] eng_wdata_q;
  cmb_bus_rsp_t                     eng_rsp_q;
  logic                             eng_snap_armed_q;
  logic                             eng_snap_ack_q;
  logic         [SNAP_MSB:SNAP_LSB] eng_status_hold_q;
  logic                             eng_diag_armed_q;
  logic                             eng_diag_ack_q;
  logic         [       DIAG_W-1:0] eng_diag_hold_q;

  // synchronized into tck
  logic                             ready_sync;
  logic                             ack_sync;
  logic                             seen_sync;
  logic                             snap_ack_sync;
  logic                             diag_ack_sync;

  // synchronized into clk
  logic                             eng_req_sync;
  logic                             eng_snap_req_sync;
  logic                             eng_diag_req_sync;
  logic                             eng_ready_seen_sync;
  logic                             eng_link_sync;

  // seen resets to 1 so that the link waits for a fresh low echo after trst
  cmb_sync #(
      .WIDTH(5),
      .RESET_VALUE(5'b11110)
  ) u_sync_tck (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   ({eng_diag_ack_q, eng_snap_ack_q, eng_seen_q, eng_ack_q, eng_ready_q}),
      .q_o   ({diag_ack_sync, snap_ack_sync, seen_sync, ack_sync, ready_sync})
  );

  // the requests reset to 1 so that the engine half ignores a request that was
  // already high when its reset ended, and the ready echo to 1 so that ready
  // waits for the tck half to have seen it low
  cmb_sync #(
      .WIDTH(5),
      .RESET_VALUE(5'b11111)
  ) u_sync_clk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i({req_q, diag_req_q, snap_req_q, ready_seen_q, link_on_q}),
      .q_o({eng_req_sync, eng_diag_req_sync, eng_snap_req_sync, eng_ready_seen_sync, eng_link_sync})
  );

  logic link_up;
  logic launch_ok;
  logic launch_refused;
  logic abort;
  logic respond;
  logic finish;

  // after trst or an engine reset nothing is requested until the engine half
  // has echoed the link low while drained and then high again, so a request
  // withdrawn without a handshake can never be answered as a new one
  link_state_e link_d;

  always_comb begin
    link_d = link_q;
    if (!ready_sync) link_d = LINK_DOWN;
    else if (link_q == LINK_DOWN && !seen_sync) link_d = LINK_WAIT;
    else if (link_q == LINK_WAIT && seen_sync) link_d = LINK_UP;
  end

  // The link flag for the engine half is a flop of its own, loaded from the
  // next state, because the compare of link_q can glitch when both bits change.
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      link_q <= LINK_DOWN;
      link_on_q <= 1'b0;
    end else begin
      link_q <= link_d;
      link_on_q <= (link_d != LINK_DOWN);
    end
  end

  assign link_up = (link_q == LINK_UP);

  // access handshake, tck half

  assign launch_ok = launch_i & link_up & ready_sync & ~busy_q & ~ack_sync;
  assign launch_refused = launch_i & ~launch_ok;
  assign abort = busy_q & ~ready_sync;
  assign respond = req_q & ack_sync & ready_sync;
  assign finish = busy_q & ~req_q & ~ack_sync & ready_sync;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      req_q <= 1'b0;
      busy_q <= 1'b0;
      acc_err_q <= 1'b0;
      rdata_q <= '0;
      ready_seen_q <= 1'b0;
    end else begin
      ready_seen_q <= ready_sync;
      if (launch_ok) begin
        req_q <= 1'b1;
        busy_q <= 1'b1;
        acc_err_q <= 1'b0;
      end else if (abort) begin
        req_q <= 1'b0;
        busy_q <= 1'b0;
        acc_err_q <= 1'b1;
      end else if (respond) begin
        req_q <= 1'b0;
        acc_err_q <= acc_err_q | launch_refused | eng_rsp_q.err;
        if (!write_q) rdata_q <= eng_rsp_q.rdata;
      end else begin
        if (finish) busy_q <= 1'b0;
        if (launch_refused) acc_err_q <= 1'b1;
      end
    end
  end

  // request fields have no reset and change only at a launch
  always_ff @(posedge tck_i) begin
    if (launch_ok) begin
      write_q <= write_i;
      addr_q  <= addr_i;
      wdata_q <= wdata_i;
    end
  end

  assign busy_o = busy_q | ack_sync | (~link_up & ready_sync);
  assign acc_err_o = acc_err_q;
  assign last_addr_o = addr_q;
  assign rdata_o = rdata_q;
  assign target_ready_o = ready_sync;

  // status snapshot, tck half
  // A request pending while target-ready is low is dropped, because the engine
  // half will not answer a request that was already high when its reset ended.
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      snap_req_q <= 1'b0;
      snap_valid_q <= 1'b0;
      status_q <= '0;
    end else if (!ready_sync) begin
      snap_req_q <= 1'b0;
    end else if (snap_req_q && snap_ack_sync) begin
      snap_req_q <= 1'b0;
      snap_valid_q <= 1'b1;
      status_q <= eng_status_hold_q;
    end else if (!snap_req_q && !snap_ack_sync && link_up) begin
      snap_req_q <= 1'b1;
    end
  end

  always_comb begin
    status_o = '0;
    status_o[SNAP_MSB:SNAP_LSB] = status_q;
    status_o[SNAP_VALID_BIT] = snap_valid_q;
  end

  // diagnostic snapshot, tck half
  // An Update-DR raises the request at once when the handshake is idle, and
  // is kept wanted otherwise. A request dropped by an engine reset stays
  // wanted and is raised again on the next link.
  logic diag_copy;
  logic diag_drop;
  logic diag_start;

  assign diag_copy = diag_req_q & diag_ack_sync & ready_sync;
  assign diag_drop = diag_req_q & ~ready_sync;
  assign diag_start = link_up & ready_sync & (diag_want_q | diag_req_i) & ~diag_req_q &
      ~diag_ack_sync;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      diag_want_q <= 1'b0;
      diag_req_q <= 1'b0;
      diag_q <= '0;
    end else begin
      if (diag_start) diag_want_q <= 1'b0;
      else if (diag_req_i || diag_drop) diag_want_q <= 1'b1;

      if (diag_copy || diag_drop) diag_req_q <= 1'b0;
      else if (diag_start) diag_req_q <= 1'b1;

      if (diag_copy) diag_q <= eng_diag_hold_q;
    end
  end

  // A capture in the copy cycle takes the held word itself, which the
  // acknowledge keeps stable, so a capture one Run-Test/Idle cycle after the
  // requesting Update-DR gets the new snapshot at 50 MHz.
  assign diag_pending_o = diag_want_q | (diag_req_q & ~diag_copy);
  assign diag_o = diag_copy ? eng_diag_hold_q : diag_q;

  // target ready, set only once the tck half has seen it low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) eng_ready_q <= 1'b0;
    else if (!eng_ready_seen_sync) eng_ready_q <= 1'b1;
  end

  // access handshake, engine half
  logic eng_accept;
  logic eng_withdrawn;

  assign eng_accept = (eng_state_q == ENG_IDLE) & eng_ready_q & eng_req_sync & eng_armed_q;
  assign eng_withdrawn = eng_armed_q | ~eng_req_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_state_q <= ENG_IDLE;
      eng_armed_q <= 1'b0;
      eng_ack_q   <= 1'b0;
      eng_valid_q <= 1'b0;
    end else begin
      if (eng_accept) eng_armed_q <= 1'b0;
      else if (!eng_req_sync) eng_armed_q <= 1'b1;

      unique case (eng_state_q)
        ENG_IDLE: begin
          if (eng_accept) begin
            eng_state_q <= ENG_ACCESS;
            eng_valid_q <= 1'b1;
          end
        end
        ENG_ACCESS: begin
          if (bus_ack_i) begin
            eng_valid_q <= 1'b0;
            if (eng_withdrawn) begin
              eng_state_q <= ENG_IDLE;
            end else begin
              eng_state_q <= ENG_HOLD;
              eng_ack_q   <= 1'b1;
            end
          end
        end
        ENG_HOLD: begin
          if (!eng_req_sync) begin
            eng_state_q <= ENG_IDLE;
            eng_ack_q   <= 1'b0;
          end
        end
        default: eng_state_q <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (eng_accept) begin
      eng_write_q <= write_q;
      eng_addr_q  <= {addr_q, 2'b00};
      eng_wdata_q <= wdata_q;
    end
    if (eng_state_q == ENG_ACCESS && bus_ack_i) eng_rsp_q <= bus_rsp_i;
  end

  assign bus_req_o.valid = eng_valid_q;
  assign bus_req_o.write = eng_write_q;
  assign bus_req_o.addr  = eng_addr_q;
  assign bus_req_o.wdata = eng_wdata_q;

  // link echo, dropped only once every request is low and nothing is pending
  logic eng_drained;

  assign eng_drained = (eng_state_q == ENG_IDLE) & ~eng_ack_q & ~eng_snap_ack_q &
      ~eng_diag_ack_q & ~eng_req_sync & ~eng_snap_req_sync & ~eng_diag_req_sync;

  // the echo resets high, so a low echo is always one given after the link fell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) eng_seen_q <= 1'b1;
    else if (eng_link_sync) eng_seen_q <= 1'b1;
    else if (eng_drained) eng_seen_q <= 1'b0;
  end

  // snapshots, engine half
  // A hold register loads only for a request seen low since the last load or
  // reset. After a short rst_ni the tck half can still copy on an acknowledge
  // given before it, so a reload then would change the word under the copy.
  logic eng_snap_load;
  logic eng_diag_load;

  assign eng_snap_load = eng_ready_q & eng_snap_req_sync & eng_snap_armed_q & ~eng_snap_ack_q;
  assign eng_diag_load = eng_ready_q & eng_diag_req_sync & eng_diag_armed_q & ~eng_diag_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_snap_armed_q <= 1'b0;
      eng_snap_ack_q <= 1'b0;
      eng_diag_armed_q <= 1'b0;
      eng_diag_ack_q <= 1'b0;
    end else begin
      if (eng_snap_load) eng_snap_armed_q <= 1'b0;
      else if (!eng_snap_req_sync) eng_snap_armed_q <= 1'b1;

      if (eng_snap_load) eng_snap_ack_q <= 1'b1;
      else if (!eng_snap_req_sync) eng_snap_ack_q <= 1'b0;

      if (eng_diag_load) eng_diag_armed_q <= 1'b0;
      else if (!eng_diag_req_sync) eng_diag_armed_q <= 1'b1;

      if (eng_diag_load) eng_diag_ack_q <= 1'b1;
      else if (!eng_diag_req_sync) eng_diag_ack_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eng_snap_load) eng_status_hold_q <= status_word_i[SNAP_MSB:SNAP_LSB];
    if (eng_diag_load) eng_diag_hold_q <= diag_word_i;
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as a synchronous input
  // verilator lint_off SYNCASYNCNET

  // tck half
  property fields_held;
    @(posedge tck_i) disable iff (!trst_ni) req_q |=> !req_q || $stable(
        {write_q, addr_q, wdata_q}
    );
  endproperty

  property raise_on_link;
    @(posedge tck_i) disable iff (!trst_ni) $rose(
        req_q
    ) || $rose(
        snap_req_q
    ) || $rose(
        diag_req_q
    ) |-> $past(
        link_up
    );
  endproperty

  assert property (@(posedge tck_i) disable iff (!trst_ni) req_q |-> busy_q);
  assert property (@(posedge tck_i) disable iff (!trst_ni) link_on_q == (link_q != LINK_DOWN));
  assert property (fields_held);
  assert property (@(posedge tck_i) disable iff (!trst_ni) launch_ok |-> !busy_q && !req_q);
  assert property (raise_on_link);
  assert property (@(posedge tck_i) disable iff (!trst_ni) snap_req_q && snap_ack_sync |-> $stable(
      eng_status_hold_q
  ));
  assert property (@(posedge tck_i) disable iff (!trst_ni) diag_req_q && diag_ack_sync |-> $stable(
      eng_diag_hold_q
  ));
  assert property (@(posedge tck_i) disable iff (!trst_ni) $rose(
      snap_req_q
  ) || $rose(
      diag_req_q
  ) |-> $past(
      ready_sync
  ));
  assert property (@(posedge tck_i) disable iff (!trst_ni) respond |-> $stable(eng_rsp_q));

  // engine half
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(eng_ack_q) |-> $past(eng_req_sync));
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_valid_q |-> eng_state_q == ENG_ACCESS);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   eng_valid_q && !bus_ack_i |=> eng_valid_q && $stable(
      bus_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_ack_i |-> eng_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_accept |-> $stable(
      {write_q, addr_q, wdata_q}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_ack_q |-> eng_state_q == ENG_HOLD);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   eng_snap_ack_q |=> !eng_snap_ack_q || $stable(
      eng_status_hold_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(eng_snap_armed_q && eng_snap_ack_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(eng_diag_armed_q && eng_diag_ack_q));

  // no load while the tck half may copy, whatever reset came between
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_snap_load |-> !(
      snap_req_q && snap_ack_sync
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_diag_load |-> !(
      diag_req_q && diag_ack_sync
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   eng_diag_ack_q |=> !eng_diag_ack_q || $stable(
      eng_diag_hold_q
  ));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
