module cmb_qsc (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        go_i,
    input  logic        cancel_i,
    input  logic        done_i,
    input  logic [15:0] timeout_i,
    output logic        free_o,
    output logic        granted_o,
    output logic        grant_evt_o,
    output logic        timeout_evt_o,
    output logic        stuck_evt_o,
    output logic        qsc_req_o,
    input  logic        qsc_ack_i
);

  localparam int unsigned CNT_W = 16;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  typedef enum logic [2:0] {
    QSC_INIT,
    QSC_IDLE,
    QSC_REQ,
    QSC_GRANT,
    QSC_LATE,
    QSC_DROP
  } qsc_state_e;

  qsc_state_e state_q;
  logic [CNT_W-1:0] cnt_q;
  logic req_q;
  logic cancel_q;
  logic grant_evt_q;
  logic timeout_evt_q;
  logic [CNT_W-1:0] stuck_q;
  logic stuck_seen_q;
  logic stuck_evt_q;

  logic [CNT_W:0] low_needed;
  logic expired;
  logic ack_wait;

  // after reset the acknowledge must stay low this long before a first request
  assign low_needed = (timeout_i == '0) ? (CNT_W + 1)'(1) : {1'b0, timeout_i};
  assign expired = (timeout_i != '0) && (cnt_q >= timeout_i);

  // waits for the acknowledge to fall
  assign ack_wait = (state_q == QSC_INIT) || (state_q == QSC_DROP);


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= QSC_INIT;
      cnt_q         <= '0;
      req_q         <= 1'b0;
      cancel_q      <= 1'b0;
      grant_evt_q   <= 1'b0;
      timeout_evt_q <= 1'b0;
    end else begin
      grant_evt_q   <= 1'b0;
      timeout_evt_q <= 1'b0;
      unique case (state_q)
        QSC_INIT: begin
          if (qsc_ack_i) begin
            cnt_q <= '0;
          end else if ({1'b0, cnt_q} + (CNT_W + 1)'(1) >= low_needed) begin
            state_q <= QSC_IDLE;
          end else begin
            cnt_q <= cnt_q + 1'b1;
          end
        end

        // an acknowledge that rises without a request is waited out as after reset
        QSC_IDLE: begin
          if (qsc_ack_i) begin
            state_q <= QSC_INIT;
            cnt_q   <= '0;
          end else if (go_i) begin
            state_q  <= QSC_REQ;
            req_q    <= 1'b1;
            cancel_q <= 1'b0;
            cnt_q    <= '0;
          end
        end

        QSC_REQ: begin
          if (qsc_ack_i) begin
            if (cancel_q || cancel_i) begin
              state_q <= QSC_DROP;
              req_q   <= 1'b0;
            end else begin
              state_q     <= QSC_GRANT;
              grant_evt_q <= 1'b1;
            end
          end else if (expired) begin
            state_q       <= QSC_LATE;
            timeout_evt_q <= 1'b1;
          end else begin
            cancel_q <= cancel_q || cancel_i;
            if (cnt_q != CNT_MAX) begin
              cnt_q <= cnt_q + 1'b1;
            end
          end
        end

        QSC_GRANT: begin
          if (done_i) begin
            state_q <= QSC_DROP;
            req_q   <= 1'b0;
          end
        end

        // the late grant is released unused
        QSC_LATE: begin
          if (qsc_ack_i) begin
            state_q <= QSC_DROP;
            req_q   <= 1'b0;
          end
        end

        QSC_DROP: begin
          if (!qsc_ack_i) begin
            state_q <= QSC_IDLE;
          end
        end

        default: state_q <= QSC_INIT;
      endcase
    end
  end

  // an acknowledge stuck high is reported once per wait, and the wait goes on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q      <= '0;
      stuck_seen_q <= 1'b0;
      stuck_evt_q  <= 1'b0;
    end else begin
      stuck_evt_q <= 1'b0;
      if (!ack_wait || !qsc_ack_i) begin
        stuck_q <= '0;
      end else if (stuck_q != CNT_MAX) begin
        stuck_q <= stuck_q + 1'b1;
      end
      if (!ack_wait) begin
        stuck_seen_q <= 1'b0;
      end else if (qsc_ack_i && timeout_i != '0 && stuck_q >= timeout_i && !stuck_seen_q) begin
        stuck_seen_q <= 1'b1;
        stuck_evt_q  <= 1'b1;
      end
    end
  end

  assign free_o        = (state_q == QSC_IDLE) && !qsc_ack_i;
  assign granted_o     = (state_q == QSC_GRANT);
  assign grant_evt_o   = grant_evt_q;
  assign timeout_evt_o = timeout_evt_q;
  assign stuck_evt_o   = stuck_evt_q;
  assign qsc_req_o     = req_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_not_withdrawn :
  assert property (qsc_req_o && !qsc_ack_i && state_q != QSC_GRANT |=> qsc_req_o);

  a_raise_after_ack_low :
  assert property (!qsc_req_o ##1 qsc_req_o |-> $past(!qsc_ack_i));

  a_drop_then_ack_low :
  assert property (qsc_req_o ##1 !qsc_req_o |-> state_q == QSC_DROP);

  a_grant_acked :
  assert property (grant_evt_o |-> $past(qsc_ack_i) && granted_o);

  a_timeout_late :
  assert property (timeout_evt_o |-> qsc_req_o && state_q != QSC_GRANT);

  a_go_when_free :
  assert property (go_i |-> free_o);

  a_stuck_waiting :
  assert property (stuck_evt_o |-> ack_wait && !qsc_req_o && !free_o);

  a_stuck_once :
  assert property (stuck_evt_o |=> !stuck_evt_o);
`endif

endmodule
