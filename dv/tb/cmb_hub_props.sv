module cmb_hub_props
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type store_req_t = cmb_hub_store_req_t,
    // cycles a fuse request may be seen with repair_ready_o high before its acknowledge
    parameter int unsigned SERVE_BOUND = 12,
    // assertions checked by a proof, one bit each in the order of the list below
    parameter logic [11:0] CHECK = '1,
    // cover groups of a cover proof: fuse server and engine bus, collector, PROGRAM
    parameter logic [2:0] COVER = '1,
    localparam int unsigned NENG = CFG.neng,
    localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild,
    localparam int unsigned NWORD = MACROS * CFG.neng,
    localparam int unsigned FUSE_ADDR_W = $clog2(CFG.fuse_words)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,

    // host tap and link ports
    input logic             tms_i,
    input logic [NPORT-1:0] port_tms_o,
    input logic [NPORT-1:0] port_trst_no,
    input logic [      3:0] host_state,
    input logic             host_rti,
    input logic             host_tlr,
    input logic [NPORT-1:0] active,
    input logic [NPORT-1:0] ready_level,
    input logic [NPORT-1:0] ready_sampled,

    // fuse array
    input logic                   fuse_rd_req_o,
    input logic [FUSE_ADDR_W-1:0] fuse_rd_addr_o,
    input logic                   fuse_rd_ack_i,
    input logic [           31:0] fuse_rd_data_i,
    input logic                   fuse_rd_err_i,
    input logic                   fuse_pg_req_o,
    input logic [FUSE_ADDR_W-1:0] fuse_pg_addr_o,
    input logic [           31:0] fuse_pg_data_o,
    input logic                   fuse_pg_ack_i,

    // collector's store port and the flags
    input store_req_t       collect_store_req,
    input logic             collect_store_gnt,
    input logic [NWORD-1:0] held,

    // engine fuse ports
    input logic             repair_ready_o,
    input logic [ NENG-1:0] eng_rst_ni,
    input logic [ NENG-1:0] eng_fuse_req_i,
    input logic [ NENG-1:0] eng_fuse_ack_o,

    // engine bus
    input logic [NENG-1:0] eng_psel_o,
    input logic            eng_penable_o
);

  localparam logic [3:0] TLR = 4'd0;
  localparam int unsigned PAIR_W = FUSE_ADDR_W - 1;
  localparam int unsigned CNT_W = 5;

  typedef enum logic [1:0] {
    HDR_NONE,
    HDR_BODY,
    HDR_MARK,
    HDR_VOIDED
  } hdr_stage_e;

  // 1149.1 state after one rising edge, in the encoding of the hub's own tap
  function automatic logic [3:0] tap_next(logic [3:0] state, logic tms);
    case (state)
      4'd0: return tms ? 4'd0 : 4'd1;
      4'd1: return tms ? 4'd2 : 4'd1;
      4'd2: return tms ? 4'd9 : 4'd3;
      4'd3: return tms ? 4'd5 : 4'd4;
      4'd4: return tms ? 4'd5 : 4'd4;
      4'd5: return tms ? 4'd8 : 4'd6;
      4'd6: return tms ? 4'd7 : 4'd6;
      4'd7: return tms ? 4'd8 : 4'd4;
      4'd8: return tms ? 4'd2 : 4'd1;
      4'd9: return tms ? 4'd0 : 4'd10;
      4'd10: return tms ? 4'd12 : 4'd11;
      4'd11: return tms ? 4'd12 : 4'd11;
      4'd12: return tms ? 4'd15 : 4'd13;
      4'd13: return tms ? 4'd14 : 4'd13;
      4'd14: return tms ? 4'd15 : 4'd11;
      4'd15: return tms ? 4'd2 : 4'd1;
      default: return 4'd0;
    endcase
  endfunction

  // links as the ports see them, one falling edge back
  logic [NPORT-1:0] active_q;
  logic             rti_q;
  logic             tlr_q;
  logic [NPORT-1:0] sampled_q;
  logic [NPORT-1:0] joined;
  logic [NPORT-1:0] left;
  logic             joins_in_idle;
  logic             leaves_for_cause;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      active_q  <= '0;
      rti_q     <= 1'b0;
      tlr_q     <= 1'b1;
      sampled_q <= '0;
    end else begin
      active_q  <= active;
      rti_q     <= host_rti;
      tlr_q     <= host_tlr;
      sampled_q <= ready_sampled;
    end
  end

  assign joined = active & ~active_q;
  assign left = ~active & active_q;
  assign joins_in_idle = joined == '0 || rti_q;
  assign leaves_for_cause = (left & ~(rti_q || tlr_q ? '1 : (~sampled_q | ~ready_level))) == '0;

  // port taps, reset by their own trst
  logic [NPORT-1:0][3:0] port_state_q;
  logic                  ports_follow;

  for (genvar p = 0; p < NPORT; p++) begin : g_port_tap
    logic [3:0] state_q;

    always_ff @(posedge tck_i or negedge port_trst_no[p]) begin
      if (!port_trst_no[p]) state_q <= TLR;
      else state_q <= tap_next(state_q, port_tms_o[p]);
    end

    assign port_state_q[p] = state_q;
  end

  always_comb begin
    ports_follow = 1'b1;
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (active[p] && port_state_q[p] != host_state) ports_follow = 1'b0;
    end
  end

  // program steps against the pair found blank last
  logic                   pg_req_q;
  logic                   pg_ack_q;
  logic                   pg_new;
  logic                   rd_blank_even_q;
  logic [FUSE_ADDR_W-1:0] rd_addr_last_q;
  logic                   target_valid_q;
  logic [     PAIR_W-1:0] target_q;
  logic                   target_found;
  logic                   repair_written_q;
  logic [           31:0] repair_value_q;
  logic [           31:0] body_value_q;
  logic                   repair_done_q;
  logic                   body_done_q;
  logic                   repair_back_q;
  logic                   body_back_q;
  hdr_stage_e             hdr_stage_q;
  logic                   pg_in_pair;
  logic                   pg_repair_once;
  logic                   pg_header_order;
  logic                   marker_after_read;
  logic                   pg_odd;
  logic                   rd_target;

  assign pg_new = fuse_pg_req_o && !(pg_req_q && !pg_ack_q);
  assign pg_odd = fuse_pg_addr_o[0];
  assign target_found = fuse_rd_ack_i && fuse_rd_addr_o[0] && !fuse_rd_err_i && fuse_rd_data_i == '0 &&
      rd_blank_even_q && rd_addr_last_q == {fuse_rd_addr_o[FUSE_ADDR_W-1:1], 1'b0};
  assign rd_target = fuse_rd_ack_i && target_valid_q && fuse_rd_addr_o[FUSE_ADDR_W-1:1] == target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pg_req_q         <= 1'b0;
      pg_ack_q         <= 1'b0;
      rd_blank_even_q  <= 1'b0;
      rd_addr_last_q   <= '0;
      target_valid_q   <= 1'b0;
      target_q         <= '0;
      repair_written_q <= 1'b0;
      repair_value_q   <= '0;
      body_value_q     <= '0;
      repair_done_q    <= 1'b0;
      body_done_q      <= 1'b0;
      repair_back_q    <= 1'b0;
      body_back_q      <= 1'b0;
      hdr_stage_q      <= HDR_NONE;
    end else begin
      pg_req_q <= fuse_pg_req_o;
      pg_ack_q <= fuse_pg_ack_i;
      if (fuse_rd_ack_i) begin
        rd_addr_last_q  <= fuse_rd_addr_o;
        rd_blank_even_q <= !fuse_rd_addr_o[0] && !fuse_rd_err_i && fuse_rd_data_i == '0;
      end

      if (target_found) begin
        target_valid_q   <= 1'b1;
        target_q         <= fuse_rd_addr_o[FUSE_ADDR_W-1:1];
        repair_written_q <= 1'b0;
        repair_done_q    <= 1'b0;
        body_done_q      <= 1'b0;
        repair_back_q    <= 1'b0;
        body_back_q      <= 1'b0;
        hdr_stage_q      <= HDR_NONE;
      end else begin
        if (pg_new && pg_odd) begin
          repair_written_q <= 1'b1;
          repair_value_q   <= fuse_pg_data_o;
          repair_back_q    <= 1'b0;
        end
        if (pg_new && !pg_odd) begin
          body_back_q <= 1'b0;
          if (fuse_pg_data_o == HDR_MARKER) hdr_stage_q <= HDR_MARK;
          else if (fuse_pg_data_o == HDR_VOID) hdr_stage_q <= HDR_VOIDED;
          else begin
            hdr_stage_q  <= HDR_BODY;
            body_value_q <= fuse_pg_data_o;
          end
        end
        if (fuse_pg_req_o && fuse_pg_ack_i && pg_odd) repair_done_q <= 1'b1;
        if (fuse_pg_req_o && fuse_pg_ack_i && !pg_odd && fuse_pg_data_o[31:29] == '0) body_done_q <= 1'b1;
        if (rd_target && fuse_rd_addr_o[0]) begin
          repair_back_q <= repair_done_q && !fuse_rd_err_i && fuse_rd_data_i == repair_value_q;
        end
        if (rd_target && !fuse_rd_addr_o[0]) begin
          body_back_q <= body_done_q && !fuse_rd_err_i && fuse_rd_data_i == body_value_q;
        end
      end
    end
  end

  assign pg_in_pair = !pg_new || (target_valid_q && fuse_pg_addr_o[FUSE_ADDR_W-1:1] == target_q);
  assign pg_repair_once = !(pg_new && pg_odd) || !repair_written_q;
  assign pg_header_order = !(pg_new && !pg_odd) ||
      (fuse_pg_data_o == HDR_VOID ? hdr_stage_q != HDR_VOIDED :
       fuse_pg_data_o == HDR_MARKER ? hdr_stage_q == HDR_BODY :
       hdr_stage_q == HDR_NONE && fuse_pg_data_o[31:29] == '0);
  assign marker_after_read = !(pg_new && !pg_odd && fuse_pg_data_o == HDR_MARKER) ||
      (repair_back_q && body_back_q);

  // collector's writes
  logic collect_write;
  logic write_not_held;

  assign collect_write = collect_store_req.valid && collect_store_req.write && collect_store_gnt;
  assign write_not_held = !collect_write || !held[collect_store_req.addr[$clog2(NWORD)-1:0]];

  // fuse requests: cycles seen, and answered
  // A request seen anew after an engine reset restarts its count, so an answer must come at
  // least one cycle into the current request.
  logic [NENG-1:0][CNT_W-1:0] wait_q;
  logic [NENG-1:0]            answered_q;
  logic [NENG-1:0]            seen;
  logic                       serve_in_time;
  logic                       serve_once;
  logic                       serve_current;

  assign seen = eng_fuse_req_i & eng_rst_ni & {NENG{repair_ready_o}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= '0;
      answered_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NENG; e++) begin
        if (!seen[e] || eng_fuse_ack_o[e]) wait_q[e] <= '0;
        else if (wait_q[e] != '1) wait_q[e] <= wait_q[e] + 1'b1;
        if (!eng_fuse_req_i[e] || !eng_rst_ni[e]) answered_q[e] <= 1'b0;
        else if (eng_fuse_ack_o[e]) answered_q[e] <= 1'b1;
      end
    end
  end

  always_comb begin
    serve_in_time = 1'b1;
    serve_once    = 1'b1;
    serve_current   = 1'b1;
    for (int unsigned e = 0; e < NENG; e++) begin
      if (seen[e] && !eng_fuse_ack_o[e] && 32'(wait_q[e]) + 1 >= SERVE_BOUND) serve_in_time = 1'b0;
      if (eng_fuse_ack_o[e] && (!eng_fuse_req_i[e] || answered_q[e])) serve_once = 1'b0;
      if (eng_fuse_ack_o[e] && (!seen[e] || wait_q[e] == '0)) serve_current = 1'b0;
    end
  end

  // engine bus
  logic [NENG-1:0] stuck_q;
  logic            bus_left_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stuck_q <= '0;
    else stuck_q <= eng_psel_o & ~eng_rst_ni;
  end

  assign bus_left_reset = stuck_q == '0 || ((eng_psel_o & stuck_q) == '0 && !eng_penable_o);

`ifdef FORMAL
  // the proof harness assumes its environment and checks each property as one expression
  always @(negedge tck_i) begin
    if (trst_ni) begin
      if (CHECK[0]) p1_join_in_idle : assert (joins_in_idle);
      if (CHECK[1]) p1_leave_for_cause : assert (leaves_for_cause);
    end
  end

  always_comb begin
    if (CHECK[2]) p2_ports_follow : assert (ports_follow);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (CHECK[3]) p3_in_pair : assert (pg_in_pair);
      if (CHECK[4]) p3_repair_once : assert (pg_repair_once);
      if (CHECK[5]) p3_header_order : assert (pg_header_order);
      if (CHECK[6]) p4_marker_after_read : assert (marker_after_read);
      if (CHECK[7]) p5_write_not_held : assert (write_not_held);
      if (CHECK[8]) p6_in_time : assert (serve_in_time);
      if (CHECK[9]) p6_once : assert (serve_once);
      if (CHECK[10]) p6_current : assert (serve_current);
      if (CHECK[11]) p7_bus_left_reset : assert (bus_left_reset);
    end
  end

`ifdef HUB_COVER
  // the link harness stops clk_i and the repair harness stops tck_i
`ifdef HUB_LINK
  always @(negedge tck_i) begin
    if (trst_ni) begin
      c_join : cover (joined != '0);
      c_leave_idle : cover (left != '0 && rti_q);
      c_leave_loss : cover (left != '0 && !rti_q && !tlr_q);
    end
  end

  always_comb begin
    c_linked_shift : cover (active != '0 && host_state == 4'd4);
  end
`else
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (COVER[0]) begin
        c_serve_answer : cover (eng_fuse_ack_o[0] && wait_q[0] >= CNT_W'(2));
        c_serve_reset : cover (eng_fuse_req_i[0] && !eng_rst_ni[0] && wait_q[0] != '0);
        c_bus_reset : cover (stuck_q != '0);
      end
      if (COVER[1]) c_collect_write : cover (collect_write);
      if (COVER[2]) begin
        c_pg_repair : cover (pg_new && pg_odd);
        c_pg_marker : cover (pg_new && !pg_odd && fuse_pg_data_o == HDR_MARKER);
        c_pg_void : cover (pg_new && !pg_odd && fuse_pg_data_o == HDR_VOID);
      end
    end
  end
`endif
`endif
`else
  // links
  p1_join_in_idle :
  assert property (@(negedge tck_i) disable iff (trst_ni !== 1'b1) joins_in_idle)
  else $error("port linked at a falling edge outside run-test/idle");

  p1_leave_for_cause :
  assert property (@(negedge tck_i) disable iff (trst_ni !== 1'b1) leaves_for_cause)
  else $error("port parked outside run-test/idle with no reset and no loss of power good");

  p2_ports_follow_rise :
  assert property (@(posedge tck_i) disable iff (trst_ni !== 1'b1) ports_follow)
  else $error("linked port tap out of step with the host tap");

  p2_ports_follow_fall :
  assert property (@(negedge tck_i) disable iff (trst_ni !== 1'b1) ports_follow)
  else $error("linked port tap out of step with the host tap");

  // program
  p3_in_pair :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) pg_in_pair)
  else $error("fuse word %0d programmed outside the pair found blank", fuse_pg_addr_o);

  p3_repair_once :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) pg_repair_once)
  else $error("repair word of pair %0d programmed twice", target_q);

  p3_header_order :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) pg_header_order)
  else $error("header step %h out of order after stage %0d", fuse_pg_data_o, hdr_stage_q);

  p4_marker_after_read :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) marker_after_read)
  else $error("marker programmed before both words read back");

  // collect
  p5_write_not_held :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) write_not_held)
  else $error("collector wrote held store word %0d", collect_store_req.addr);

  // fuse server
  p6_in_time :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) serve_in_time)
  else $error("fuse request seen %0d cycles without an answer", SERVE_BOUND);

  p6_once :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) serve_once)
  else $error("fuse acknowledge without a request or twice for one request");

  p6_current :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) serve_current)
  else $error("fuse acknowledge across an engine reset");

  // engine bus
  p7_bus_left_reset :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) bus_left_reset)
  else $error("engine bus transfer still on an engine in reset");
`endif

endmodule

`ifndef FORMAL
bind cmb_hub_top cmb_hub_props #(
    .CFG(CFG)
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
`endif
