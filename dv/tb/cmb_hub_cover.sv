// A point with several parts keeps a sticky flag for each part and is hit once every flag is
// set in one run. A point whose parts come from different cases has a property for each part,
// named for the point, two underscores and the part. The flags have no reset, so a part seen
// before a reset of the hub still counts.
`define FUSE cmb_hub_top.u_fuse
`define LINK cmb_hub_top.u_link
`define SERVE cmb_hub_top.u_serve
`define COLLECT cmb_hub_top.u_collect
`define APB cmb_hub_top.u_apb
`define REGS cmb_hub_top.u_regs
`define STORE cmb_hub_top.u_store

module cmb_hub_cover
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic [2*CFG.neng+CFG.nchild-1:0] port_ready_i,
    input logic psel_i,
    input logic [CFG.neng-1:0] eng_rst_ni,
    input logic [CFG.neng-1:0] eng_fuse_req_i,
    input logic [CFG.neng-1:0] eng_psel_o,
    input logic fuse_pg_err_i
);
  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild;
  localparam int unsigned NWORD = MACROS * CFG.neng;
  localparam int unsigned NPAIR = CFG.fuse_words / 2;

  // fuse controller states and steps, as encoded in the controller
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_CLEAR = 4'd1;
  localparam logic [3:0] ST_PAIR = 4'd7;
  localparam logic [3:0] ST_OP = 4'd8;
  localparam logic [3:0] ST_CHECK = 4'd9;
  localparam logic [3:0] ST_CLEAN = 4'd10;
  localparam logic [3:0] OP_PRE_REP = 4'd1;
  localparam logic [3:0] OP_PG_REP = 4'd2;
  localparam logic [3:0] OP_PG_BODY = 4'd3;
  localparam logic [3:0] OP_PG_MARK = 4'd6;
  localparam logic [3:0] OP_PG_VOID = 4'd8;
  localparam logic [2:0] C_IDLE = 3'd0;
  localparam logic [2:0] C_ARM = 3'd1;

  // A child hub sits in a generate block of its own in the JTAG testbench.
  string path;
  bit child;

  initial begin
    path  = $sformatf("%m");
    child = path.len() > 21 &&
        path.substr(path.len() - 22, path.len() - 1) == ".g_child.u_hub.u_cover";
  end

  // link ports
  bit lost_running = 0;
  bit lost_stopped = 0;
  bit trst_scan = 0;
  bit linked_any = 0;
  realtime tck_rise = 0;
  realtime tck_period = 0;
  int unsigned tck_edges = 0;

  always @(posedge tck_i) begin
    tck_period = $realtime - tck_rise;
    tck_rise   = $realtime;
    tck_edges++;
  end

  always @(negedge tck_i) linked_any = |`LINK.linked_q;

  always @(negedge trst_ni) if (linked_any) trst_scan = 1;

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    realtime fall_at;
    bit linked_at_fall;
    bit running_at_fall;
    int unsigned edges_at_fall;

    always @(negedge port_ready_i[p]) begin
      fall_at = $realtime;
      linked_at_fall = `LINK.linked_q[p];
      running_at_fall = tck_period > 0 && $realtime - tck_rise <= tck_period;
      edges_at_fall = tck_edges;
    end

    // short: below one TCK period with TCK running, stopped: no TCK edge during or just before
    always @(posedge port_ready_i[p]) begin
      if (linked_at_fall && running_at_fall && $realtime - fall_at < tck_period) lost_running = 1;
      if (linked_at_fall && !running_at_fall && tck_edges == edges_at_fall) lost_stopped = 1;
    end
  end

  // load classes and reasons
  bit [3:0] load_seen = '0;
  bit load_all = 0;
  bit [5:0] bad_reason = '0;
  bit [NWORD-1:0] loaded = '0;
  bit replaced = 0;
  bit [NPAIR-1:0] blank_last = '0;
  bit [NPAIR-1:0] blank_now = '0;
  bit blank_then_err = 0;
  logic [3:0] state_past = '0;
  cmb_hub_header_t hdr;
  int unsigned pair_index;
  bit rec_bad;

  assign hdr = cmb_hub_header_t'(`FUSE.hdr_q);
  assign pair_index = 32'(`FUSE.pair_q) / 2;
  assign rec_bad = `FUSE.rec_q && !`FUSE.blank_q && !`FUSE.void_q && !`FUSE.pair_valid;

  always @(posedge clk_i) begin
    state_past <= `FUSE.state_q;

    // a load starts with the clear of the store
    if (`FUSE.state_q == ST_CLEAR && state_past != ST_CLEAR) begin
      load_seen  = '0;
      loaded     = '0;
      blank_last = blank_now;
      blank_now  = '0;
    end

    if (rst_ni && `FUSE.chk_q) begin
      if ((`FUSE.hdr_q == '0) && (`FUSE.rep_q == '0) && !`FUSE.hdr_err_q && !`FUSE.rep_err_q)
        blank_now[pair_index] = 1;
      if ((`FUSE.hdr_err_q || `FUSE.rep_err_q) && blank_last[pair_index]) blank_then_err = 1;
      if (!`FUSE.pair_blank && !`FUSE.pair_void) begin
        if (`FUSE.hdr_err_q || `FUSE.rep_err_q) bad_reason[0] = 1;
        else if (hdr.marker != 2'b11) bad_reason[1] = 1;
        else if (hdr.reserved != '0) bad_reason[2] = 1;
        else if (32'(hdr.eng) >= NENG) bad_reason[3] = 1;
        else if (32'(hdr.macro) >= MACROS) bad_reason[4] = 1;
        else if (!`FUSE.pair_crc) bad_reason[5] = 1;
      end
    end

    if (rst_ni && `FUSE.rec_q) begin
      if (`FUSE.blank_q) load_seen[0] = 1;
      else if (`FUSE.void_q) load_seen[1] = 1;
      else if (`FUSE.pair_valid) load_seen[2] = 1;
      else load_seen[3] = 1;
      if (!`FUSE.blank_q && !`FUSE.void_q && `FUSE.pair_valid) begin
        if (loaded[`FUSE.rec_addr_q]) replaced = 1;
        loaded[`FUSE.rec_addr_q] = 1;
      end
    end
    if (&load_seen) load_all = 1;
  end

  // program steps
  bit [2:0] cut_step = '0;
  logic [3:0] last_step = '0;
  bit [1:0] abort_at = '0;
  bit [1:0] empty_cmd = '0;

  always @(posedge clk_i) begin
    if (!rst_ni || `FUSE.state_q inside {ST_IDLE, ST_CLEAN}) last_step <= '0;
    else if (`FUSE.pg_ack) last_step <= `FUSE.op_q;

    if (rst_ni && `FUSE.abort_i && `FUSE.state_q inside {ST_PAIR, ST_OP, ST_CHECK})
      abort_at[`FUSE.retry_q] = 1;
    if (rst_ni && `FUSE.prog_i && `FUSE.dirty_i == '0) empty_cmd[0] = 1;
    if (rst_ni && `COLLECT.start_i && `COLLECT.mask_i == '0) empty_cmd[1] = 1;
  end

  always @(negedge rst_ni) begin
    if (last_step == OP_PG_REP) cut_step[0] = 1;
    if (last_step == OP_PG_BODY) cut_step[1] = 1;
    if (last_step == OP_PG_MARK) cut_step[2] = 1;
  end

  // collector
  bit [1:0] collect_cut = '0;

  always @(posedge clk_i) begin
    if (rst_ni && `COLLECT.skip && `COLLECT.ebus_rsp_i.done && `COLLECT.ebus_rsp_i.err)
      collect_cut[0] = 1;
    if (rst_ni && `COLLECT.skip && (`COLLECT.rst_now || `COLLECT.cut_q)) collect_cut[1] = 1;
  end

  // pass-through
  bit [1:0] pass_cut = '0;

  always @(posedge clk_i) begin
    if (rst_ni && `REGS.pass_in_reset) pass_cut[0] = 1;
    if (rst_ni && `APB.owner_pass_q && `APB.cut) pass_cut[1] = 1;
  end

  // window and register rules
  bit [1:0] window_perr = '0;
  bit [3:0] refuse_apb = '0;
  bit [2:0] refuse_tap = '0;
  bit access_refused;
  bit [1:0] refuse_kind;

  always_comb begin
    refuse_kind = 2'd3;
    if (!`REGS.mapped) refuse_kind = 2'd0;
    else if (`REGS.acc_write && !`REGS.writable) refuse_kind = 2'd1;
    else if (`REGS.acc_write && !`REGS.acc_strb_ok) refuse_kind = 2'd2;
  end

  assign access_refused = rst_ni && `REGS.refuse;

  always @(posedge clk_i) begin
    if (rst_ni && `REGS.win_parity) window_perr[0] = 1;
    if (rst_ni && `STORE.access_req_q.valid && `STORE.access_req_q.write &&
        `STORE.access_req_q.set_dirty && `STORE.old_perr)
      window_perr[1] = 1;
    if (access_refused && `REGS.apb_access) refuse_apb[refuse_kind] = 1;
    if (access_refused && `REGS.tap_access && refuse_kind != 2'd2)
      refuse_tap[refuse_kind == 2'd3 ? 2'd2 : refuse_kind] = 1;
  end

  // resets
  bit [4:0] reset_at = '0;
  bit [2:0] first_after = '0;
  bit loading_past = 0;
  bit program_past = 0;
  bit collect_past = 0;
  bit pass_past = 0;
  bit bridge_past = 0;
  bit rst_past = 0;
  logic [1:0] trst_sync = '0;
  logic [NENG-1:0] eng_past = '0;

  always @(posedge clk_i) begin
    loading_past <= rst_ni && `FUSE.loading_o;
    program_past <= rst_ni && `FUSE.state_q inside {ST_PAIR, ST_OP, ST_CHECK, ST_CLEAN};
    collect_past <= rst_ni && `COLLECT.busy_o;
    pass_past    <= rst_ni && `REGS.apb_pass_q;
    bridge_past  <= rst_ni && `REGS.bus_req_i.valid;
    rst_past     <= rst_ni;
    trst_sync    <= {trst_sync[0], trst_ni};
    eng_past     <= eng_rst_ni;

    if (rst_ni && !rst_past && psel_i) first_after[0] = 1;
    if (rst_ni && trst_sync == 2'b01 && psel_i) first_after[1] = 1;
    if (rst_ni && |(eng_rst_ni & ~eng_past & (eng_fuse_req_i | eng_psel_o))) first_after[2] = 1;
  end

  always @(negedge rst_ni) begin
    if (loading_past) reset_at[0] = 1;
    if (program_past) reset_at[1] = 1;
    if (collect_past) reset_at[2] = 1;
    if (pass_past) reset_at[3] = 1;
  end

  always @(negedge trst_ni) if (bridge_past) reset_at[4] = 1;

  // link network
  link_rti :
  cover property (@(negedge tck_i) trst_ni && `LINK.host_rti_i &&
                  |(`LINK.pending_q & ~`LINK.linked_q & `LINK.ready_sampled));
  link_refused :
  cover property (@(negedge tck_i) trst_ni && |`LINK.refused);
  link_lost_running :
  cover property (@(posedge clk_i) lost_running);
  link_lost_stopped :
  cover property (@(posedge clk_i) lost_stopped);
  link_meet_fall :
  cover property (@(negedge tck_i) trst_ni &&
                  |(`LINK.fallen & `LINK.would_refuse_q));
  link_tlr_tms :
  cover property (@(negedge tck_i) trst_ni && `LINK.host_tlr_i && |`LINK.linked_q);
  link_trst_scan :
  cover property (@(posedge clk_i) trst_scan);
  flag_capture_edge :
  cover property (@(negedge tck_i) trst_ni && `LINK.net_capture_i && !`LINK.host_tlr_i &&
                  (|`LINK.lost || |`LINK.refused));
  child_link :
  cover property (@(negedge tck_i) child && trst_ni && |`LINK.linked_q);

  // power-on load
  load_class :
  cover property (@(posedge clk_i) load_all);
  load_bad_reason :
  cover property (@(posedge clk_i) &bad_reason);
  load_replace :
  cover property (@(posedge clk_i) replaced);
  load_blank_err :
  cover property (@(posedge clk_i) blank_then_err);
  record_cut :
  cover property (@(posedge clk_i) &cut_step);
  serve_wait :
  cover property (@(posedge clk_i) rst_ni && !`SERVE.ready_i && |(eng_fuse_req_i & eng_rst_ni));

  // PROGRAM
  prog_pass_over :
  cover property (@(posedge clk_i) rst_ni && `FUSE.state_q == ST_CHECK &&
                  `FUSE.op_q == OP_PRE_REP && (`FUSE.pass_q || `FUSE.ack_differs));
  prog_void_retry :
  cover property (@(posedge clk_i) rst_ni && `FUSE.state_q == ST_CLEAN && `FUSE.retry_q);
  prog_fail :
  cover property (@(posedge clk_i) rst_ni && `FUSE.state_q == ST_CHECK &&
                  `FUSE.op_q == OP_PG_VOID && `FUSE.retry_q);
  prog_pg_err :
  cover property (@(posedge clk_i) rst_ni && `FUSE.pg_ack && fuse_pg_err_i);
  fuse_full :
  cover property (@(posedge clk_i) rst_ni && `FUSE.state_q == ST_PAIR && `FUSE.pair_full);
  prog_abort :
  cover property (@(posedge clk_i) &abort_at);
  cmd_empty :
  cover property (@(posedge clk_i) &empty_cmd);

  // fuse ports
  serve_parity :
  cover property (@(posedge clk_i) rst_ni && |`SERVE.answer_eng && `SERVE.store_rsp_i.perr);
  serve_drop :
  cover property (@(posedge clk_i) rst_ni && `SERVE.read_q.valid && `SERVE.ready_i &&
                  `SERVE.answer_eng == '0);
  serve_macro_range :
  cover property (@(posedge clk_i) rst_ni && |`SERVE.bad_addr);
  serve_collect_meet :
  cover property (@(posedge clk_i) rst_ni && `STORE.req_i[2].valid && `STORE.req_i[2].write &&
                  `STORE.req_i[0].valid && `STORE.req_i[0].addr == `STORE.req_i[2].addr);

  // COLLECT
  collect_skip_ready :
  cover property (@(posedge clk_i) rst_ni && `COLLECT.phase_q == 3'd2 &&
                  `COLLECT.ebus_rsp_i.done && !`COLLECT.fail &&
                  !`COLLECT.ebus_rsp_i.rdata[ENG_STATUS_MEM_READY]);
  collect_skip_pending :
  cover property (@(posedge clk_i) rst_ni && `COLLECT.dec_q && `COLLECT.pending_bit_q);
  collect_skip_held :
  cover property (@(posedge clk_i) rst_ni && `COLLECT.dec_q && !`COLLECT.pending_bit_q &&
                  `COLLECT.field_bit_q && `COLLECT.held_bit);
  collect_err :
  cover property (@(posedge clk_i) &collect_cut);
  collect_periodic_wait :
  cover property (@(posedge clk_i) rst_ni && `COLLECT.due_q && `COLLECT.phase_q == C_IDLE &&
                  `COLLECT.other_busy_i);
  collect_abort :
  cover property (@(posedge clk_i) rst_ni && `COLLECT.abort_i &&
                  !(`COLLECT.phase_q inside {C_IDLE, C_ARM}));

  // pass-through
  pass_turn :
  cover property (@(posedge clk_i) rst_ni && `APB.pass_req_i.valid && `APB.collect_req_i.valid);
  pass_reset :
  cover property (@(posedge clk_i) &pass_cut);

  // registers
  window_clean :
  cover property (@(posedge clk_i) rst_ni && `STORE.access_req_q.valid &&
                  `STORE.access_req_q.write && `STORE.access_req_q.set_dirty &&
                  !`STORE.changed);
  window_parity :
  cover property (@(posedge clk_i) &window_perr);
  refuse_rule__apb_unmapped :
  cover property (@(posedge clk_i) refuse_apb[0]);
  refuse_rule__apb_read_only :
  cover property (@(posedge clk_i) refuse_apb[1]);
  refuse_rule__apb_strobe :
  cover property (@(posedge clk_i) refuse_apb[2]);
  refuse_rule__apb_rule :
  cover property (@(posedge clk_i) refuse_apb[3]);
  refuse_rule__bridge_unmapped :
  cover property (@(posedge clk_i) refuse_tap[0]);
  refuse_rule__bridge_read_only :
  cover property (@(posedge clk_i) refuse_tap[1]);
  refuse_rule__bridge_rule :
  cover property (@(posedge clk_i) refuse_tap[2]);
  meet_apb_bridge :
  cover property (@(posedge clk_i) rst_ni && `REGS.apb_access && `REGS.bus_req_i.valid &&
                  !`REGS.tap_ack_q);
  event_clear_raise :
  cover property (@(posedge clk_i) rst_ni && |(`REGS.event_set & `REGS.event_clear));

  // resets
  reset_each__load :
  cover property (@(posedge clk_i) reset_at[0]);
  reset_each__program :
  cover property (@(posedge clk_i) reset_at[1]);
  reset_each__collect :
  cover property (@(posedge clk_i) reset_at[2]);
  reset_each__pass :
  cover property (@(posedge clk_i) reset_at[3]);
  reset_each__trst_bridge :
  cover property (@(posedge clk_i) reset_at[4]);
  first_access__rst :
  cover property (@(posedge clk_i) first_after[0]);
  first_access__trst :
  cover property (@(posedge clk_i) first_after[1]);
  first_access__engine :
  cover property (@(posedge clk_i) first_after[2]);

endmodule

`undef FUSE
`undef LINK
`undef SERVE
`undef COLLECT
`undef APB
`undef REGS
`undef STORE

bind cmb_hub_top cmb_hub_cover #(.CFG(CFG)) u_cover (.*);
