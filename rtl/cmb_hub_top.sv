module cmb_hub_top
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    localparam int unsigned NENG = CFG.neng,
    localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild,
    localparam int unsigned NWORD = MACROS * CFG.neng,
    localparam int unsigned FUSE_ADDR_W = $clog2(CFG.fuse_words)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,

    // host tap
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // link ports
    output logic [NPORT-1:0] port_tms_o,
    output logic [NPORT-1:0] port_tdi_o,
    input  logic [NPORT-1:0] port_tdo_i,
    output logic [NPORT-1:0] port_trst_no,
    input  logic [NPORT-1:0] port_ready_i,

    // apb slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // engine bus
    output logic [NENG-1:0]            eng_psel_o,
    output logic                       eng_penable_o,
    output logic                       eng_pwrite_o,
    output logic [ENG_ADDR_W-1:0]      eng_paddr_o,
    output logic [            31:0]    eng_pwdata_o,
    output logic [             3:0]    eng_pstrb_o,
    output logic [             2:0]    eng_pprot_o,
    input  logic [NENG-1:0][31:0]      eng_prdata_i,
    input  logic [NENG-1:0]            eng_pready_i,
    input  logic [NENG-1:0]            eng_pslverr_i,
    input  logic [NENG-1:0]            eng_rst_ni,

    // engine fuse ports
    input  logic [NENG-1:0]                  eng_fuse_req_i,
    input  logic [NENG-1:0][MACRO_IDX_W-1:0] eng_fuse_addr_i,
    output logic [NENG-1:0]                  eng_fuse_ack_o,
    output logic [NENG-1:0][           31:0] eng_fuse_data_o,
    output logic [NENG-1:0]                  eng_fuse_err_o,

    // fuse array
    output logic                   fuse_rd_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr_o,
    input  logic                   fuse_rd_ack_i,
    input  logic [           31:0] fuse_rd_data_i,
    input  logic                   fuse_rd_err_i,
    output logic                   fuse_pg_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_pg_addr_o,
    output logic [           31:0] fuse_pg_data_o,
    input  logic                   fuse_pg_ack_i,
    input  logic                   fuse_pg_err_i,

    // results
    output logic repair_ready_o,
    output logic irq_o,
    output logic hub_err_o
);

  localparam int unsigned USER_SERVE = 0;
  localparam int unsigned USER_FUSE = 1;
  localparam int unsigned USER_COLLECT = 2;
  localparam int unsigned USER_WINDOW = 3;
  localparam int unsigned USERS = 4;

  // host access and link network
  logic                          host_rti;
  logic                          host_tlr;
  logic                          net_capture;
  logic                          net_update;
  logic         [   NPORT-1:0]   net_link;
  logic                          hub_tdo;
  logic         [   NPORT-1:0]   link_tck;
  logic         [   NPORT-1:0]   link_copy;
  logic                          link_lost_flag;
  logic                          link_refused_flag;
  logic                          link_lost_pulse;
  logic                          link_refused_pulse;
  cmb_pkg::cmb_bus_req_t         bridge_req;
  logic                          bridge_ack;
  cmb_pkg::cmb_bus_rsp_t         bridge_rsp;
  logic         [          15:0] status_word;

  // clk side
  cmb_hub_regs_in_t              regs_in;
  cmb_hub_regs_out_t             regs_out;
  cmb_hub_store_req_t [USERS-1:0] store_req;
  logic               [USERS-1:0] store_gnt;
  cmb_hub_store_rsp_t [USERS-1:0] store_rsp;
  logic               [NWORD-1:0] dirty;
  logic               [NWORD-1:0] held;
  cmb_hub_ebus_req_t             pass_req;
  cmb_hub_ebus_rsp_t             pass_rsp;
  cmb_hub_ebus_req_t             collect_req;
  cmb_hub_ebus_rsp_t             collect_rsp;
  logic                          fuse_ready;
  logic                          fuse_loading;
  logic                          fuse_busy;
  cmb_hub_cmd_e                  fuse_cmd;
  logic         [FUSE_NEXT_W-1:0] fuse_next;
  logic         [ LOAD_ERR_W-1:0] load_err_cnt;
  logic                          load_done_evt;
  logic                          load_err_evt;
  logic                          prog_done_evt;
  logic                          prog_fail_evt;
  logic                          fuse_full_evt;
  logic                          fuse_parity_evt;
  logic                          serve_parity_evt;
  logic                          collect_busy;
  logic                          collect_armed;
  logic                          collect_periodic;
  logic                          collect_done_evt;
  logic                          collect_err_evt;
  logic                          collect_changed_evt;
  logic                          collect_parity_evt;
  logic [NENG-1:0][MACROS-1:0]   unrep;
  logic         [   NPORT-1:0]   link_clk;
  logic                          lost_pulse_clk;
  logic                          refused_pulse_clk;
  logic                          lost_pulse_q;
  logic                          refused_pulse_q;

  cmb_hub_access #(
      .CFG(CFG)
  ) u_access (
      .tck_i           (tck_i),
      .trst_ni         (trst_ni),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .tdo_o           (hub_tdo),
      .tdo_oe_o        (tdo_oe_o),
      .host_rti_o      (host_rti),
      .host_tlr_o      (host_tlr),
      .net_capture_o   (net_capture),
      .net_update_o    (net_update),
      .net_link_o      (net_link),
      .link_i          (link_tck),
      .link_lost_i     (link_lost_flag),
      .link_refused_i  (link_refused_flag),
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bus_req_o       (bridge_req),
      .bus_ack_i       (bridge_ack),
      .bus_rsp_i       (bridge_rsp),
      .status_word_i   (status_word)
  );

  cmb_hub_link #(
      .CFG(CFG)
  ) u_link (
      .tck_i            (tck_i),
      .trst_ni          (trst_ni),
      .tms_i            (tms_i),
      .hub_tdo_i        (hub_tdo),
      .host_rti_i       (host_rti),
      .host_tlr_i       (host_tlr),
      .net_capture_i    (net_capture),
      .net_update_i     (net_update),
      .net_link_i       (net_link),
      .tdo_o            (tdo_o),
      .port_tms_o       (port_tms_o),
      .port_tdi_o       (port_tdi_o),
      .port_tdo_i       (port_tdo_i),
      .port_trst_no     (port_trst_no),
      .port_ready_i     (port_ready_i),
      .link_o           (link_tck),
      .link_copy_o      (link_copy),
      .lost_flag_o      (link_lost_flag),
      .refused_flag_o   (link_refused_flag),
      .lost_event_o     (link_lost_pulse),
      .refused_event_o  (link_refused_pulse)
  );

  // link state into clk, each bit alone
  cmb_sync #(
      .WIDTH(NPORT + 2)
  ) u_sync_link (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({link_refused_pulse, link_lost_pulse, link_copy}),
      .q_o   ({refused_pulse_clk, lost_pulse_clk, link_clk})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_pulse_q    <= 1'b0;
      refused_pulse_q <= 1'b0;
    end else begin
      lost_pulse_q    <= lost_pulse_clk;
      refused_pulse_q <= refused_pulse_clk;
    end
  end

  // repair data
  cmb_hub_store #(
      .CFG(CFG),
      .USERS(USERS),
      .USER_SERVE(USER_SERVE),
      .req_t(cmb_hub_store_req_t),
      .rsp_t(cmb_hub_store_rsp_t)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (store_req),
      .gnt_o  (store_gnt),
      .rsp_o  (store_rsp),
      .dirty_o(dirty),
      .held_o (held)
  );

  cmb_hub_fuse #(
      .CFG(CFG),
      .store_req_t(cmb_hub_store_req_t),
      .store_rsp_t(cmb_hub_store_rsp_t)
  ) u_fuse (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .prog_i         (regs_out.prog),
      .reload_i       (regs_out.reload),
      .abort_i        (regs_out.abort),
      .dirty_i        (dirty),
      .store_req_o    (store_req[USER_FUSE]),
      .store_gnt_i    (store_gnt[USER_FUSE]),
      .store_rsp_i    (store_rsp[USER_FUSE]),
      .fuse_rd_req_o  (fuse_rd_req_o),
      .fuse_rd_addr_o (fuse_rd_addr_o),
      .fuse_rd_ack_i  (fuse_rd_ack_i),
      .fuse_rd_data_i (fuse_rd_data_i),
      .fuse_rd_err_i  (fuse_rd_err_i),
      .fuse_pg_req_o  (fuse_pg_req_o),
      .fuse_pg_addr_o (fuse_pg_addr_o),
      .fuse_pg_data_o (fuse_pg_data_o),
      .fuse_pg_ack_i  (fuse_pg_ack_i),
      .fuse_pg_err_i  (fuse_pg_err_i),
      .ready_o        (fuse_ready),
      .loading_o      (fuse_loading),
      .busy_o         (fuse_busy),
      .cmd_o          (fuse_cmd),
      .fuse_next_o    (fuse_next),
      .load_err_cnt_o (load_err_cnt),
      .load_done_o    (load_done_evt),
      .load_err_o     (load_err_evt),
      .prog_done_o    (prog_done_evt),
      .prog_fail_o    (prog_fail_evt),
      .fuse_full_o    (fuse_full_evt),
      .parity_err_o   (fuse_parity_evt)
  );

  cmb_hub_serve #(
      .CFG(CFG),
      .store_req_t(cmb_hub_store_req_t),
      .store_rsp_t(cmb_hub_store_rsp_t)
  ) u_serve (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (fuse_ready),
      .eng_rst_ni    (eng_rst_ni),
      .fuse_req_i    (eng_fuse_req_i),
      .fuse_addr_i   (eng_fuse_addr_i),
      .fuse_ack_o    (eng_fuse_ack_o),
      .fuse_data_o   (eng_fuse_data_o),
      .fuse_err_o    (eng_fuse_err_o),
      .store_req_o   (store_req[USER_SERVE]),
      .store_gnt_i   (store_gnt[USER_SERVE]),
      .store_rsp_i   (store_rsp[USER_SERVE]),
      .parity_err_o  (serve_parity_evt)
  );

  // engine bus and collector
  cmb_hub_collect #(
      .CFG(CFG),
      .store_req_t(cmb_hub_store_req_t),
      .store_rsp_t(cmb_hub_store_rsp_t),
      .ebus_req_t(cmb_hub_ebus_req_t),
      .ebus_rsp_t(cmb_hub_ebus_rsp_t)
  ) u_collect (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (regs_out.collect),
      .abort_i        (regs_out.abort),
      .mask_i         (regs_out.collect_mask[NENG-1:0]),
      .period_i       (regs_out.collect_period),
      .period_we_i    (regs_out.period_we),
      .ready_i        (fuse_ready),
      .other_busy_i   (fuse_busy | regs_out.window_busy),
      .cmd_write_i    (regs_out.prog | regs_out.reload),
      .hold_i         (regs_out.collect_hold),
      .eng_rst_ni     (eng_rst_ni),
      .held_i         (held),
      .ebus_req_o     (collect_req),
      .ebus_rsp_i     (collect_rsp),
      .store_req_o    (store_req[USER_COLLECT]),
      .store_gnt_i    (store_gnt[USER_COLLECT]),
      .store_rsp_i    (store_rsp[USER_COLLECT]),
      .busy_o         (collect_busy),
      .armed_o        (collect_armed),
      .periodic_o     (collect_periodic),
      .unrep_o        (unrep),
      .done_o         (collect_done_evt),
      .err_o          (collect_err_evt),
      .changed_o      (collect_changed_evt),
      .parity_err_o   (collect_parity_evt)
  );

  cmb_hub_apb #(
      .CFG(CFG),
      .ebus_req_t(cmb_hub_ebus_req_t),
      .ebus_rsp_t(cmb_hub_ebus_rsp_t)
  ) u_apb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pass_req_i   (pass_req),
      .pass_rsp_o   (pass_rsp),
      .collect_req_i(collect_req),
      .collect_rsp_o(collect_rsp),
      .eng_rst_ni   (eng_rst_ni),
      .psel_o       (eng_psel_o),
      .penable_o    (eng_penable_o),
      .pwrite_o     (eng_pwrite_o),
      .paddr_o      (eng_paddr_o),
      .pwdata_o     (eng_pwdata_o),
      .pstrb_o      (eng_pstrb_o),
      .pprot_o      (eng_pprot_o),
      .prdata_i     (eng_prdata_i),
      .pready_i     (eng_pready_i),
      .pslverr_i    (eng_pslverr_i)
  );

  // registers
  always_comb begin
    regs_in                  = '0;
    regs_in.ready            = fuse_ready;
    regs_in.loading          = fuse_loading;
    regs_in.fuse_busy        = fuse_busy;
    regs_in.fuse_cmd         = fuse_cmd;
    regs_in.collect_busy     = collect_busy;
    regs_in.collect_armed    = collect_armed;
    regs_in.collect_periodic = collect_periodic;
    regs_in.fuse_next        = fuse_next;
    regs_in.load_err_cnt     = load_err_cnt;
    for (int e = 0; e < NENG; e++) begin
      regs_in.dirty[e] = dirty[e*MACROS+:MACROS];
      regs_in.held[e]  = held[e*MACROS+:MACROS];
      regs_in.unrep[e] = unrep[e];
    end
    regs_in.link[NPORT-1:0]  = link_clk;
    regs_in.load_done        = load_done_evt;
    regs_in.load_err         = load_err_evt;
    regs_in.collect_done     = collect_done_evt;
    regs_in.collect_err      = collect_err_evt;
    regs_in.changed          = collect_changed_evt;
    regs_in.prog_done        = prog_done_evt;
    regs_in.prog_fail        = prog_fail_evt;
    regs_in.fuse_full        = fuse_full_evt;
    regs_in.parity_err       = serve_parity_evt | collect_parity_evt | fuse_parity_evt;
    regs_in.link_refused     = refused_pulse_clk & ~refused_pulse_q;
    regs_in.link_lost        = lost_pulse_clk & ~lost_pulse_q;
  end

  cmb_hub_regs #(
      .CFG(CFG),
      .store_req_t(cmb_hub_store_req_t),
      .store_rsp_t(cmb_hub_store_rsp_t),
      .ebus_req_t(cmb_hub_ebus_req_t),
      .ebus_rsp_t(cmb_hub_ebus_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .eng_rst_ni   (eng_rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .bus_req_i    (bridge_req),
      .bus_ack_o    (bridge_ack),
      .bus_rsp_o    (bridge_rsp),
      .pass_req_o   (pass_req),
      .pass_rsp_i   (pass_rsp),
      .store_req_o  (store_req[USER_WINDOW]),
      .store_gnt_i  (store_gnt[USER_WINDOW]),
      .store_rsp_i  (store_rsp[USER_WINDOW]),
      .regs_i       (regs_in),
      .regs_o       (regs_out),
      .status_word_o(status_word),
      .irq_o        (irq_o),
      .hub_err_o    (hub_err_o)
  );

  assign repair_ready_o = fuse_ready;

endmodule
