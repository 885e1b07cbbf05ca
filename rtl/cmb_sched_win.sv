module cmb_sched_win #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG),
    localparam int unsigned NS = cmb_pkg::NUM_STREAMS_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic mem_ready_i,
    input logic lock_i,
    // software run
    input logic sw_wait_i,
    input logic sw_abort_i,
    input logic [NS-1:0] sw_streams_i,
    input logic sw_tables_i,
    input logic [NM-1:0] sw_mask_i,
    output logic pick_sw_o,
    output logic job_sw_o,
    output logic sw_requested_o,
    output logic sw_granted_o,
    output logic sw_grant_o,
    output logic sw_timeout_o,
    output logic sw_none_o,
    // window's own run
    input logic eng_free_i,
    input logic ana_busy_i,
    input logic ana_quiet_i,
    input logic march_start_i,
    input logic march_done_i,
    input logic [NM-1:0] run_mask_i,
    input logic [NM-1:0] tt_busy_i,
    output logic load_o,
    output logic [NM-1:0] own_mask_o,
    output logic launch_o,
    output logic test_start_o,
    output logic test_end_o,
    // repairs and table triggers
    input logic [NM-1:0] rep_pending_i,
    input logic repair_done_i,
    input logic table_due_i,
    output logic [NM-1:0] win_mask_o,
    // slicing
    input logic [23:0] slice_period_i,
    input logic slice_period_we_i,
    // quiesce handshake
    output logic qsc_req_o,
    output logic [NS-1:0] qsc_streams_o,
    output logic qsc_tables_o,
    input logic qsc_ack_i,
    input logic [NS-1:0] stream_live_i,
    input logic [15:0] qsc_timeout_i,
    output logic qsc_granted_o,
    output logic [NM-1:0] qsc_window_o,
    output logic stuck_evt_o,
    output logic timeout_evt_o
);

  import cmb_pkg::*;

  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NUM_STREAMS = num_streams(CFG);
  localparam int unsigned NG = NUM_STREAMS + 1;
  localparam int unsigned GRP_W = (NG > 1) ? $clog2(NG) : 1;

  // group 0 is the tables, group 1 + s the history macros of stream s
  function automatic logic [NS-1:0] group_streams(logic [GRP_W-1:0] group);
    logic [NS-1:0] streams;
    streams = '0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      streams[s] = (32'(group) == s + 1);
    end
    return streams;
  endfunction

  function automatic logic [GRP_W-1:0] next_group(logic [GRP_W-1:0] group);
    return (32'(group) == NG - 1) ? '0 : group + 1'b1;
  endfunction

  typedef enum logic [2:0] {
    WIN_IDLE,
    WIN_WAIT,
    WIN_LAUNCH,
    WIN_RUN,
    WIN_ANA,
    WIN_REPAIR,
    WIN_DROP
  } win_state_e;

  win_state_e win_q;
  logic job_sw_q;
  logic job_slice_q;
  logic job_table_q;
  logic [NM-1:0] win_mask_q;

  logic qsc_go;
  logic [NS-1:0] qsc_streams;
  logic qsc_tables;
  logic qsc_cancel;
  logic qsc_done;
  logic qsc_free;
  logic qsc_granted;
  logic qsc_grant_evt;
  logic qsc_timeout_evt;
  logic qsc_stuck_evt;
  logic [NS-1:0] qsc_streams_q;
  logic qsc_tables_q;
  logic [NM-1:0] qsc_window_q;
  logic [NM-1:0] qsc_window;
  logic [NM-1:0] own_mask;
  logic win_launch;

  // slicing and repair rotation
  logic [23:0] slice_cnt_q;
  logic slice_due_q;
  logic slice_expire;
  logic [GRP_W-1:0] slice_grp_q;
  logic [GRP_W-1:0] rep_last_q;
  logic [GRP_W-1:0] rep_pick_q;
  logic rep_pick_valid_q;
  logic [GRP_W-1:0] rep_pick;
  logic rep_found;
  logic [NG-1:0] grp_pending;
  logic choose;
  logic pick_sw;
  logic pick_table;
  logic pick_slice;
  logic pick_repair;

  // window choice: software run, then a due slice or table test, then a pending repair
  always_comb begin
    grp_pending    = '0;
    grp_pending[0] = (rep_pending_i >> NH) != '0;
    for (int unsigned m = 0; m < NH; m++) begin
      grp_pending[1+m/2] = grp_pending[1+m/2] || rep_pending_i[m];
    end
  end

  assign choose      = ready_i && (win_q == WIN_IDLE) && qsc_free;
  assign pick_sw     = choose && sw_wait_i && !sw_abort_i;
  assign pick_table  = choose && !sw_wait_i && table_due_i;
  assign pick_slice  = choose && !sw_wait_i && !lock_i && slice_due_q &&
      (!table_due_i || slice_grp_q == '0);
  assign pick_repair = choose && !sw_wait_i && !table_due_i && !(slice_due_q && !lock_i) &&
      rep_pick_valid_q;

  assign qsc_go = pick_sw || pick_table || pick_slice || pick_repair;

  always_comb begin
    if (pick_sw) begin
      qsc_streams = sw_streams_i;
      qsc_tables  = sw_tables_i;
    end else if (pick_table) begin
      qsc_streams = '0;
      qsc_tables  = 1'b1;
    end else if (pick_slice) begin
      qsc_streams = group_streams(slice_grp_q);
      qsc_tables  = (slice_grp_q == '0);
    end else begin
      qsc_streams = group_streams(rep_pick_q);
      qsc_tables  = (rep_pick_q == '0);
    end
  end

  // the window's own run
  always_comb begin
    own_mask = '0;
    if (job_sw_q) begin
      own_mask = sw_mask_i & qsc_window;
    end else if (job_slice_q || job_table_q) begin
      own_mask = qsc_window;
    end
  end

  assign qsc_cancel = sw_abort_i && job_sw_q && win_q == WIN_WAIT && !qsc_granted;
  assign qsc_done = (win_q == WIN_REPAIR) && repair_done_i;
  assign win_launch = (win_q == WIN_LAUNCH) && eng_free_i && ((tt_busy_i & run_mask_i) == '0);

  // window sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q       <= WIN_IDLE;
      job_sw_q    <= 1'b0;
      job_slice_q <= 1'b0;
      job_table_q <= 1'b0;
      win_mask_q  <= '0;
    end else begin
      unique case (win_q)
        WIN_IDLE: begin
          if (qsc_go) begin
            win_q       <= WIN_WAIT;
            job_sw_q    <= pick_sw;
            job_table_q <= pick_table;
            job_slice_q <= pick_slice;
          end
        end
        WIN_WAIT: begin
          if (qsc_cancel || qsc_timeout_evt) begin
            win_q    <= WIN_DROP;
            job_sw_q <= 1'b0;
          end else if (qsc_granted) begin
            win_q <= (own_mask == '0) ? WIN_ANA : WIN_LAUNCH;
            if (own_mask == '0) begin
              job_sw_q <= 1'b0;
            end
          end
        end
        WIN_LAUNCH: begin
          if (win_launch) begin
            win_q <= WIN_RUN;
          end
        end
        WIN_RUN: begin
          if (march_done_i) begin
            win_q    <= WIN_ANA;
            job_sw_q <= 1'b0;
          end
        end
        WIN_ANA: begin
          if (!ana_busy_i && ana_quiet_i && eng_free_i) begin
            win_q      <= WIN_REPAIR;
            win_mask_q <= qsc_window;
          end
        end
        WIN_REPAIR: begin
          if (repair_done_i) begin
            win_q      <= WIN_DROP;
            win_mask_q <= '0;
          end
        end
        WIN_DROP: begin
          job_slice_q <= 1'b0;
          job_table_q <= 1'b0;
          if (qsc_free) begin
            win_q <= WIN_IDLE;
          end
        end
        default: win_q <= WIN_IDLE;
      endcase
    end
  end

  // slicing
  assign slice_expire = mem_ready_i && (slice_period_i != '0) &&
      (slice_cnt_q == slice_period_i - 24'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_cnt_q <= '0;
      slice_due_q <= 1'b0;
      slice_grp_q <= '0;
    end else begin
      if (!mem_ready_i || slice_period_we_i || slice_expire) begin
        slice_cnt_q <= '0;
      end else begin
        slice_cnt_q <= slice_cnt_q + 24'd1;
      end
      if (slice_expire) begin
        slice_due_q <= 1'b1;
      end else if (pick_slice) begin
        slice_due_q <= 1'b0;
      end
      if (job_slice_q && win_q == WIN_WAIT && (qsc_grant_evt || qsc_timeout_evt)) begin
        slice_grp_q <= next_group(slice_grp_q);
      end
    end
  end

  // pending repairs, in rotation from the group after the last served
  always_comb begin
    logic [GRP_W-1:0] group;
    group     = rep_last_q;
    rep_pick  = '0;
    rep_found = 1'b0;
    for (int unsigned k = 0; k < NG; k++) begin
      group = next_group(group);
      if (!rep_found && grp_pending[group]) begin
        rep_pick  = group;
        rep_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_last_q       <= '0;
      rep_pick_q       <= '0;
      rep_pick_valid_q <= 1'b0;
    end else begin
      rep_pick_q       <= rep_pick;
      rep_pick_valid_q <= rep_found && !pick_repair;
      if (pick_repair) begin
        rep_last_q <= rep_pick_q;
      end
    end
  end

  // quiesce handshake
  cmb_qsc u_qsc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .go_i         (qsc_go),
      .cancel_i     (qsc_cancel),
      .done_i       (qsc_done),
      .timeout_i    (qsc_timeout_i),
      .free_o       (qsc_free),
      .granted_o    (qsc_granted),
      .grant_evt_o  (qsc_grant_evt),
      .timeout_evt_o(qsc_timeout_evt),
      .stuck_evt_o  (qsc_stuck_evt),
      .qsc_req_o    (qsc_req_o),
      .qsc_ack_i    (qsc_ack_i)
  );

  // request fields, and the macros of the requested groups whose stream is not
  // live, taken in every cycle up to the grant and kept through it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qsc_streams_q <= '0;
      qsc_tables_q  <= 1'b0;
      qsc_window_q  <= '0;
    end else begin
      if (qsc_go) begin
        qsc_streams_q <= qsc_streams;
        qsc_tables_q  <= qsc_tables;
      end
      if (qsc_req_o && !qsc_granted) begin
        for (int unsigned m = 0; m < NM; m++) begin
          qsc_window_q[m] <= (m < NH) ? qsc_streams_q[m/2] && !stream_live_i[m/2] : qsc_tables_q;
        end
      end
    end
  end

  assign qsc_window    = qsc_granted ? qsc_window_q : '0;
  assign qsc_streams_o = qsc_streams_q;
  assign qsc_tables_o  = qsc_tables_q;

  assign pick_sw_o      = pick_sw;
  assign job_sw_o       = job_sw_q;
  assign sw_requested_o = job_sw_q && win_q == WIN_WAIT && !qsc_granted;
  assign sw_granted_o   = job_sw_q && (win_q == WIN_LAUNCH || (win_q == WIN_WAIT && qsc_granted));
  assign sw_grant_o     = job_sw_q && win_q == WIN_WAIT && qsc_granted;
  assign sw_timeout_o   = job_sw_q && win_q == WIN_WAIT && qsc_timeout_evt;
  assign sw_none_o      = job_sw_q && win_q == WIN_WAIT && qsc_granted && own_mask == '0;
  assign load_o         = win_q == WIN_WAIT && qsc_granted;
  assign own_mask_o     = own_mask;
  assign launch_o       = win_launch;
  assign test_start_o   = (job_slice_q || job_table_q) && win_q == WIN_RUN && march_start_i;
  assign test_end_o     = (job_slice_q || job_table_q) && win_q == WIN_RUN && march_done_i;
  assign win_mask_o     = win_mask_q;
  assign qsc_granted_o  = qsc_granted;
  assign qsc_window_o   = qsc_window;
  assign stuck_evt_o    = qsc_stuck_evt;
  assign timeout_evt_o  = qsc_timeout_evt || qsc_stuck_evt;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_one_pick :
  assert property ($onehot0({pick_sw, pick_table || pick_slice, pick_repair}));

  a_fields_stable :
  assert property (qsc_req_o |=> !qsc_req_o || ($stable(qsc_streams_o) && $stable(qsc_tables_o)));

  a_window_granted :
  assert property (qsc_window != '0 |-> qsc_granted && qsc_req_o);

  a_window_after_grant :
  assert property (win_mask_o != '0 |-> qsc_granted && qsc_req_o);

  a_own_in_window :
  assert property ((own_mask & ~qsc_window) == '0);

  a_test_own_run :
  assert property (test_start_o |-> run_mask_i == own_mask && !job_sw_q);
`endif

endmodule
