module tb_top;

  timeunit 1ps; timeprecision 1ps;

`ifdef CMB_SMALL
  localparam cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_SMALL;
`else
  localparam cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT;
`endif

  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NS = CFG.num_hash;
  localparam int unsigned NF = CFG.num_huff;
  localparam int unsigned NM = NH + NS + NF;
  localparam int unsigned HD = CFG.hist_depth;
  localparam int unsigned SD = CFG.hash_depth;
  localparam int unsigned FD = CFG.huff_depth;
  localparam int unsigned HW = CFG.hist_width;
  localparam int unsigned SW = CFG.hash_width;
  localparam int unsigned FW = CFG.huff_width;
  localparam int unsigned HAW = cmb_pkg::addr_width(HD);
  localparam int unsigned SAW = cmb_pkg::addr_width(SD);
  localparam int unsigned FAW = cmb_pkg::addr_width(FD);
  localparam int unsigned NSTREAM = cmb_pkg::NUM_STREAMS_MAX;
  localparam int unsigned CLK_HALF_PS = 1042;
  localparam int unsigned POST_REQUIREMENT = 56000;
  localparam int unsigned TT_PASS_REQUIREMENT = 32768;
  localparam logic [11:0] TT_CTRL = 12'h300;
  localparam logic [11:0] TT_STATUS = 12'h30C;
  localparam logic [11:0] TT_COUNT0 = 12'h340;
  localparam logic [11:0] FENCE = 12'h380;
  localparam int unsigned MAX_PORT_REPORTS = 10;
  localparam int unsigned NARGS = 12;
  localparam int unsigned MAX_SCAN = 1024;

  // clock and run bookkeeping
  logic clk;
  logic rst_n;
  logic post_en;
  logic [3:0] post_budget;
  longint cycle;
  longint release_cycle;
  longint max_cycles;
  int unsigned errors;
  int unsigned command_count;
  string test_name;
  string first_error;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic fuse_req;
  logic [4:0] fuse_addr;
  logic fuse_ack;
  logic [31:0] fuse_data;
  logic fuse_err;

  logic qsc_req;
  logic [NSTREAM-1:0] qsc_streams;
  logic qsc_tables;
  logic qsc_ack;
  logic [NSTREAM-1:0] stream_live;
  logic [NM-1:0] ecc_ce;
  logic [NM-1:0] ecc_ue;
  logic mem_ready;
  logic mce;
  logic [NSTREAM-1:0] stream_fence;
  logic [NSTREAM-1:0] job_retry;
  logic irq;

  logic [NH-1:0] eng_hist_re;
  logic [NH-1:0][HAW-1:0] eng_hist_raddr;
  logic [NH-1:0][HW-1:0] eng_hist_rdata;
  logic [NH-1:0] eng_hist_we;
  logic [NH-1:0][HAW-1:0] eng_hist_waddr;
  logic [NH-1:0][HW-1:0] eng_hist_wdata;
  logic [NS-1:0] eng_hash_cs;
  logic [NS-1:0] eng_hash_we;
  logic [NS-1:0][SAW-1:0] eng_hash_addr;
  logic [NS-1:0][SW-1:0] eng_hash_wdata;
  logic [NS-1:0][SW-1:0] eng_hash_rdata;
  logic [NF-1:0] eng_huff_cs;
  logic [NF-1:0] eng_huff_we;
  logic [NF-1:0][FAW-1:0] eng_huff_addr;
  logic [NF-1:0][FW-1:0] eng_huff_wdata;
  logic [NF-1:0][FW-1:0] eng_huff_rdata;

  logic [NH-1:0] mem_hist_re;
  logic [NH-1:0][HAW-1:0] mem_hist_raddr;
  logic [NH-1:0][HW:0] mem_hist_rdata;
  logic [NH-1:0] mem_hist_we;
  logic [NH-1:0][HAW-1:0] mem_hist_waddr;
  logic [NH-1:0][HW:0] mem_hist_wdata;
  logic [NS-1:0] mem_hash_cs;
  logic [NS-1:0] mem_hash_we;
  logic [NS-1:0][SAW-1:0] mem_hash_addr;
  logic [NS-1:0][SW:0] mem_hash_wdata;
  logic [NS-1:0][SW:0] mem_hash_rdata;
  logic [NF-1:0] mem_huff_cs;
  logic [NF-1:0] mem_huff_we;
  logic [NF-1:0][FAW-1:0] mem_huff_addr;
  logic [NF-1:0][FW:0] mem_huff_wdata;
  logic [NF-1:0][FW:0] mem_huff_rdata;

  // The netlist keeps the small top's ports and none of its internal names.
`ifdef CMB_NETLIST
  `define CMB_DUT cmb_top_small
`else
  `define CMB_DUT cmb_top #(.CFG(CFG))
`endif

  `CMB_DUT dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tck_i(tck),
      .trst_ni(trst_n),
      .post_en_i(post_en),
      .post_budget_i(post_budget),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .tdo_oe_o(tdo_oe),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .fuse_req_o(fuse_req),
      .fuse_addr_o(fuse_addr),
      .fuse_ack_i(fuse_ack),
      .fuse_data_i(fuse_data),
      .fuse_err_i(fuse_err),
      .qsc_req_o(qsc_req),
      .qsc_streams_o(qsc_streams),
      .qsc_tables_o(qsc_tables),
      .qsc_ack_i(qsc_ack),
      .stream_live_i(stream_live),
      .ecc_ce_i(ecc_ce),
      .ecc_ue_i(ecc_ue),
      .mem_ready_o(mem_ready),
      .mce_o(mce),
      .stream_fence_o(stream_fence),
      .job_retry_o(job_retry),
      .irq_o(irq),
      .eng_hist_re_i(eng_hist_re),
      .eng_hist_raddr_i(eng_hist_raddr),
      .eng_hist_rdata_o(eng_hist_rdata),
      .eng_hist_we_i(eng_hist_we),
      .eng_hist_waddr_i(eng_hist_waddr),
      .eng_hist_wdata_i(eng_hist_wdata),
      .eng_hash_cs_i(eng_hash_cs),
      .eng_hash_we_i(eng_hash_we),
      .eng_hash_addr_i(eng_hash_addr),
      .eng_hash_wdata_i(eng_hash_wdata),
      .eng_hash_rdata_o(eng_hash_rdata),
      .eng_huff_cs_i(eng_huff_cs),
      .eng_huff_we_i(eng_huff_we),
      .eng_huff_addr_i(eng_huff_addr),
      .eng_huff_wdata_i(eng_huff_wdata),
      .eng_huff_rdata_o(eng_huff_rdata),
      .mem_hist_re_o(mem_hist_re),
      .mem_hist_raddr_o(mem_hist_raddr),
      .mem_hist_rdata_i(mem_hist_rdata),
      .mem_hist_we_o(mem_hist_we),
      .mem_hist_waddr_o(mem_hist_waddr),
      .mem_hist_wdata_o(mem_hist_wdata),
      .mem_hash_cs_o(mem_hash_cs),
      .mem_hash_we_o(mem_hash_we),
      .mem_hash_addr_o(mem_hash_addr),
      .mem_hash_wdata_o(mem_hash_wdata),
      .mem_hash_rdata_i(mem_hash_rdata),
      .mem_huff_cs_o(mem_huff_cs),
      .mem_huff_we_o(mem_huff_we),
      .mem_huff_addr_o(mem_huff_addr),
      .mem_huff_wdata_o(mem_huff_wdata),
      .mem_huff_rdata_i(mem_huff_rdata)
  );

  // drivers and the fuse box
  cmb_apb_driver u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .paddr_o(paddr),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  cmb_tap_driver #(
      .HALF_PERIOD_PS(10000)
  ) u_tap (
      .tck_o  (tck),
      .trst_no(trst_n),
      .tms_o  (tms),
      .tdi_o  (tdi),
      .tdo_i  (tdo)
  );

  cmb_fuse_model #(
      .NM(NM)
  ) u_fuse (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (fuse_req),
      .addr_i(fuse_addr),
      .ack_o (fuse_ack),
      .data_o(fuse_data),
      .err_o (fuse_err)
  );

  // command dispatch to the macro generate blocks
  typedef enum int {
    OP_STUCK,
    OP_TRANSITION,
    OP_COUPLING,
    OP_ALIAS,
    OP_CLEAR,
    OP_POKE,
    OP_TRAFFIC_START,
    OP_TRAFFIC_STOP,
    OP_FORCE0,
    OP_FORCE1,
    OP_RELEASE,
    OP_PATTERN,
    OP_FILL,
    OP_SCAN,
    OP_DROPPED,
    OP_FORGET,
    OP_SPLIT,
    OP_SHADOW,
    OP_PEEK
  } macro_op_e;

  event macro_event;
  macro_op_e macro_op;
  int unsigned macro_sel;
  logic [255:0] arg[NARGS];

  int unsigned traffic_errors[NM];
  int unsigned traffic_checked[NM];
  logic [NM-1:0] traffic_on;
  logic [NH-1:0] scan_busy;

  // engine against macro ports, and the writes after a March begins
  logic [NH-1:0] port_check;
  int unsigned port_errors;
  logic [NH-1:0] watch_on;
  logic [NH-1:0] watch_solid;

  // collar state of each history macro while its stream's fence changes
  typedef enum int {
    FW_SERVED,
    FW_EITHER,
    FW_DROPPED
  } fw_state_e;
  fw_state_e fw_state[NH];
  logic [255:0] peek_value;

  // directed engine accesses, merged with the traffic models
  logic [NM-1:0] dir_re;
  logic [NM-1:0] dir_we;
  logic [NM-1:0][11:0] dir_addr;
  logic [NM-1:0][127:0] dir_wdata;

  // job_retry_o pulses of each stream since time zero
  int unsigned retry_count[NSTREAM];
  logic [NSTREAM-1:0] retry_last;
  bit fault_x_seen;

  // register values kept by snap for a later same
  logic [31:0] snapshot[int];

  // background APB reads, stopped by rst_ni
  bit background_on;
  bit background_busy;
  logic [11:0] background_addr;
  logic [31:0] background_value;
  logic [31:0] background_care;
  int unsigned background_reads;
  int unsigned reset_count;

  always @(negedge rst_n) reset_count++;

  // status scans over the TAP against the last cycle in which the register
  // file held each value of status bits 10:3
  longint status_held_at[256];
  bit snap_scan_on;
  bit snap_scan_busy;
  int unsigned snap_scans;
  longint snap_age_max;
  int unsigned snap_loads;
  longint snap_load_at;
  int unsigned snap_load_resets;
  longint snap_period;
  int unsigned snap_offset_max;

  // link scans around resets
  int unsigned link_waits;
  int unsigned link_launches;
  int unsigned link_refused_ready;

`ifndef CMB_NETLIST
  always @(posedge clk) begin
    status_held_at[dut.status_word[10:3]] = cycle;
    if (rst_n === 1'b1 && dut.u_access.u_bridge.eng_snap_load === 1'b1) begin
      if (snap_loads > 0 && snap_load_resets == reset_count &&
          cycle - snap_load_at > snap_period) begin
        snap_period = cycle - snap_load_at;
      end
      snap_loads++;
      snap_load_at = cycle;
      snap_load_resets = reset_count;
    end
  end
`endif

  // an APB write timed to the fall of the quiesce request, run beside the commands
  bit timed_write_busy;

  // First cycle of each port event since the rst_ni release, counted from the
  // release, and the same for the reset before. Events below NM are the fuse
  // requests of each macro.
  localparam int unsigned EVENT_MEM_READY = NM;
  localparam int unsigned EVENT_IRQ = NM + 1;
  localparam int unsigned NUM_EVENTS = NM + 2;
  localparam longint EVENT_WAIT = 100_000;
  longint event_now[NUM_EVENTS];
  longint event_before[NUM_EVENTS];

  // answers of the APB transfers timed to port events and of the TAP and APB
  // accesses placed against each other
  bit answer_err[int];
  logic [31:0] answer_data[int];
  string answer_what[int];
  bit answer_tap[int];

  // TCK cycles in Run-Test/Idle after a placed TAP write before its answer is polled
  localparam int unsigned RACE_IDLE = 6;

  function automatic bit event_high(int unsigned e);
    if (e < NM) return fuse_req === 1'b1 && fuse_addr === 5'(e);
    if (e == EVENT_MEM_READY) return mem_ready === 1'b1;
    return irq === 1'b1;
  endfunction

  function automatic string event_name(int unsigned e);
    if (e < NM) return $sformatf("the fuse request of macro %0d", e);
    if (e == EVENT_MEM_READY) return "mem_ready_o";
    return "irq_o";
  endfunction

  function automatic void event_sample(int unsigned e);
    if (event_now[e] < 0 && event_high(e)) event_now[e] = longint'(cycle) - release_cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int e = 0; e < NUM_EVENTS; e++) event_sample(e);
    end
  end

  always @(negedge rst_n) begin
    event_before = event_now;
    for (int e = 0; e < NUM_EVENTS; e++) event_now[e] = -1;
  end

  // which of two expected request orders each check saw
  int unsigned order_seen[$];

  // first and last macro access of each macro before mem_ready_o
  longint first_access[NM];
  longint last_access[NM];
  logic [NM-1:0] mem_active;

  // job scheduler and ECC events
  logic [NM-1:0] traffic_hold;
  logic [NM-1:0] eng_active;

  cmb_jobsched_model #(
      .NM(NM),
      .NH(NH),
      .NSTREAM(NSTREAM)
  ) u_jobs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .mem_ready_i(mem_ready),
      .req_i(qsc_req),
      .streams_i(qsc_streams),
      .tables_i(qsc_tables),
      .ack_o(qsc_ack),
      .live_o(stream_live),
      .hold_o(traffic_hold),
      .mem_active_i(mem_active),
      .eng_active_i(eng_active)
  );

  cmb_ecc_gen #(
      .NM(NM)
  ) u_ecc (
      .clk_i(clk),
      .ce_o (ecc_ce),
      .ue_o (ecc_ue)
  );

  `define CMB_FAULT_DISPATCH(INDEX, PW) \
  always @(macro_event) begin \
    if (macro_sel == (INDEX)) begin \
      case (macro_op) \
        OP_STUCK: u_mem.add_stuck(int'(arg[1]), int'(arg[2]), arg[3][0]); \
        OP_TRANSITION: u_mem.add_transition(int'(arg[1]), int'(arg[2]), arg[3][0]); \
        OP_COUPLING: \
          u_mem.add_coupling(int'(arg[1]), int'(arg[2]), int'(arg[3]), int'(arg[4]), \
                             int'(arg[5]), int'(arg[6])); \
        OP_ALIAS: u_mem.add_addr_alias(int'(arg[1]), int'(arg[2])); \
        OP_CLEAR: u_mem.clear_faults(); \
        OP_POKE: u_mem.poke(int'(arg[1]), arg[2][PW-1:0]); \
        OP_TRAFFIC_START: begin \
          u_eng.start(int'(arg[2]), int'(arg[3]), int'(arg[4]), int'(arg[5]), int'(arg[6])); \
          traffic_on[INDEX] = 1'b1; \
        end \
        OP_TRAFFIC_STOP: begin \
          u_eng.stop(); \
          traffic_on[INDEX] = 1'b0; \
        end \
        OP_DROPPED: u_eng.set_expect_dropped(arg[1][0]); \
        OP_FORGET: u_eng.clear_shadow(); \
        default: ; \
      endcase \
    end \
  end \
  always @(posedge clk) begin \
    traffic_errors[INDEX] <= u_eng.errors(); \
    traffic_checked[INDEX] <= u_eng.reads_checked(); \
  end \
  always @(negedge clk) begin \
    if (traffic_on[INDEX]) u_eng.running = !traffic_hold[INDEX]; \
  end \
  always @(negedge traffic_hold[INDEX]) u_eng.clear_shadow();

`ifdef CMB_NETLIST
  `define CMB_SPARE_FORCE(INDEX, PW, PATH) \
  always @(macro_event) begin \
    if (macro_sel == (INDEX) && macro_op inside {OP_FORCE0, OP_FORCE1, OP_RELEASE}) begin \
      fail("spare rows cannot be forced in the netlist"); \
    end \
  end
`else
  `define CMB_SPARE_FORCE(INDEX, PW, PATH) \
  for (genvar k = 0; k < 2; k++) begin : g_row \
    for (genvar b = 0; b < (PW); b++) begin : g_bit \
      always @(macro_event) begin \
        if (macro_sel == (INDEX) && arg[1] == k && arg[2] == b) begin \
          if (macro_op == OP_FORCE0) force PATH.u_spare.rows_q[k][b] = 1'b0; \
          else if (macro_op == OP_FORCE1) force PATH.u_spare.rows_q[k][b] = 1'b1; \
          else if (macro_op == OP_RELEASE) release PATH.u_spare.rows_q[k][b]; \
        end \
      end \
    end \
  end
`endif

  // history macros
  for (genvar i = 0; i < NH; i++) begin : g_hist
    logic [HW-1:0] traffic_wdata;
    logic [HAW-1:0] traffic_raddr;
    logic [HAW-1:0] traffic_waddr;
    logic traffic_re;
    logic traffic_we;

    cmb_sram_2p_model #(
        .DEPTH(HD),
        .PW(HW + 1),
        .AW(HAW)
    ) u_mem (
        .clk_i(clk),
        .re_i(mem_hist_re[i]),
        .raddr_i(mem_hist_raddr[i]),
        .rdata_o(mem_hist_rdata[i]),
        .we_i(mem_hist_we[i]),
        .waddr_i(mem_hist_waddr[i]),
        .wdata_i(mem_hist_wdata[i])
    );

    cmb_eng_2p_model #(
        .DEPTH(HD),
        .W(HW),
        .AW(HAW)
    ) u_eng (
        .clk_i(clk),
        .rst_ni(rst_n),
        .re_o(traffic_re),
        .raddr_o(traffic_raddr),
        .rdata_i(eng_hist_rdata[i]),
        .we_o(traffic_we),
        .waddr_o(traffic_waddr),
        .wdata_o(traffic_wdata)
    );

    assign eng_hist_re[i] = traffic_re | dir_re[i];
    assign eng_hist_raddr[i] = dir_re[i] ? HAW'(dir_addr[i]) : traffic_raddr;
    assign eng_hist_we[i] = traffic_we | dir_we[i];
    assign eng_hist_waddr[i] = dir_we[i] ? HAW'(dir_addr[i]) : traffic_waddr;
    assign eng_hist_wdata[i] = dir_we[i] ? HW'(dir_wdata[i]) : traffic_wdata;
    assign mem_active[i] = mem_hist_re[i] | mem_hist_we[i];
    assign eng_active[i] = eng_hist_re[i] | eng_hist_we[i];

    `CMB_FAULT_DISPATCH(i, HW + 1)
    `CMB_SPARE_FORCE(i, HW + 1, dut.g_hist[i].u_collar)

    always @(macro_event) begin
      if (macro_sel == i) begin
        case (macro_op)
          OP_PATTERN: u_eng.set_pattern_alternate(arg[1][0]);
          OP_FILL: u_eng.start_scan(1'b1, int'(arg[3]), int'(arg[1]), int'(arg[2]));
          OP_SCAN: u_eng.start_scan(1'b0, 0, int'(arg[1]), int'(arg[2]));
          OP_SPLIT: begin
            u_eng.start(int'(arg[1]), int'(arg[2]), int'(arg[3]), int'(arg[4]), int'(arg[5]));
            u_eng.set_write_range(int'(arg[6]), int'(arg[7]), arg[8][0]);
            traffic_on[i] = 1'b1;
          end
          OP_SHADOW: u_eng.set_shadow(int'(arg[1]), arg[2][HW-1:0]);
          OP_PEEK: peek_value = 256'(u_mem.peek(int'(arg[1])));
          default: ;
        endcase
      end
    end

    // collar state and landed writes for a generator that follows a fence
    always @(negedge clk) begin
      if (fw_on) begin
        u_eng.set_fence_state(fw_state[i] == FW_DROPPED, fw_state[i] == FW_EITHER);
        u_eng.write_landed = mem_hist_we[i] === 1'b1 && mem_hist_waddr[i] === eng_hist_waddr[i] &&
            mem_hist_wdata[i] === {eng_hist_wdata[i][HW-1], eng_hist_wdata[i]};
      end
    end

    always @(posedge clk) scan_busy[i] <= u_eng.scanning();
  end

  // An engine access must reach the macro in its own cycle, in functional and in
  // transparent mode alike. Only macros without a remap or column entry are checked.
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      for (int i = 0; i < NH; i++) begin
        if (port_check[i] && fw_state[i] == FW_SERVED && eng_hist_re[i] === 1'b1 &&
            (mem_hist_re[i] !== 1'b1 || mem_hist_raddr[i] !== eng_hist_raddr[i])) begin
          port_errors++;
          if (port_errors <= MAX_PORT_REPORTS) begin
            fail($sformatf(
                 "macro %0d: engine read of row %0d not on the macro port (re %b row %0d)",
                 i,
                 eng_hist_raddr[i],
                 mem_hist_re[i],
                 mem_hist_raddr[i]
                 ));
          end
        end
        if (port_check[i] && fw_state[i] == FW_SERVED && eng_hist_we[i] === 1'b1 &&
            (mem_hist_we[i] !== 1'b1 || mem_hist_waddr[i] !== eng_hist_waddr[i] ||
             mem_hist_wdata[i] !== {eng_hist_wdata[i][HW-1], eng_hist_wdata[i]})) begin
          port_errors++;
          if (port_errors <= MAX_PORT_REPORTS) begin
            fail($sformatf(
                 "macro %0d: engine write of row %0d not on the macro port (we %b row %0d data %h)",
                 i,
                 eng_hist_waddr[i],
                 mem_hist_we[i],
                 mem_hist_waddr[i],
                 mem_hist_wdata[i]
                 ));
          end
        end
        if (watch_on[i] && mem_hist_we[i] === 1'b1) begin
          if (mem_hist_wdata[i] === '0 || mem_hist_wdata[i] === '1) begin
            watch_solid[i] = 1'b1;
          end else if (watch_solid[i]) begin
            fail($sformatf(
                 "macro %0d: write of %h to row %0d after the March began",
                 i,
                 mem_hist_wdata[i],
                 mem_hist_waddr[i]
                 ));
          end
        end
      end
    end
  end

  // hash head macros
  for (genvar i = 0; i < NS; i++) begin : g_hash
    logic [SW-1:0] traffic_wdata;
    logic [SAW-1:0] traffic_addr;
    logic traffic_cs;
    logic traffic_we;

    cmb_sram_1p_model #(
        .DEPTH(SD),
        .PW(SW + 1),
        .AW(SAW)
    ) u_mem (
        .clk_i(clk),
        .cs_i(mem_hash_cs[i]),
        .we_i(mem_hash_we[i]),
        .addr_i(mem_hash_addr[i]),
        .wdata_i(mem_hash_wdata[i]),
        .rdata_o(mem_hash_rdata[i])
    );

    cmb_eng_1p_model #(
        .DEPTH(SD),
        .W(SW),
        .AW(SAW)
    ) u_eng (
        .clk_i(clk),
        .rst_ni(rst_n),
        .cs_o(traffic_cs),
        .we_o(traffic_we),
        .addr_o(traffic_addr),
        .wdata_o(traffic_wdata),
        .rdata_i(eng_hash_rdata[i])
    );

    assign eng_hash_cs[i] = traffic_cs | dir_re[NH+i] | dir_we[NH+i];
    assign eng_hash_we[i] = dir_re[NH+i] ? 1'b0 : (traffic_we | dir_we[NH+i]);
    assign eng_hash_addr[i] = (dir_re[NH+i] | dir_we[NH+i]) ? SAW'(dir_addr[NH+i]) : traffic_addr;
    assign eng_hash_wdata[i] = dir_we[NH+i] ? SW'(dir_wdata[NH+i]) : traffic_wdata;
    assign mem_active[NH+i] = mem_hash_cs[i];
    assign eng_active[NH+i] = eng_hash_cs[i];

    `CMB_FAULT_DISPATCH(NH + i, SW + 1)
    `CMB_SPARE_FORCE(NH + i, SW + 1, dut.g_hash[i].u_collar)
  end

  // Huffman macros
  for (genvar i = 0; i < NF; i++) begin : g_huff
    logic [FW-1:0] traffic_wdata;
    logic [FAW-1:0] traffic_addr;
    logic traffic_cs;
    logic traffic_we;

    cmb_sram_1p_model #(
        .DEPTH(FD),
        .PW(FW + 1),
        .AW(FAW)
    ) u_mem (
        .clk_i(clk),
        .cs_i(mem_huff_cs[i]),
        .we_i(mem_huff_we[i]),
        .addr_i(mem_huff_addr[i]),
        .wdata_i(mem_huff_wdata[i]),
        .rdata_o(mem_huff_rdata[i])
    );

    cmb_eng_1p_model #(
        .DEPTH(FD),
        .W(FW),
        .AW(FAW)
    ) u_eng (
        .clk_i(clk),
        .rst_ni(rst_n),
        .cs_o(traffic_cs),
        .we_o(traffic_we),
        .addr_o(traffic_addr),
        .wdata_o(traffic_wdata),
        .rdata_i(eng_huff_rdata[i])
    );

    assign eng_huff_cs[i] = traffic_cs | dir_re[NH+NS+i] | dir_we[NH+NS+i];
    assign eng_huff_we[i] = dir_re[NH+NS+i] ? 1'b0 : (traffic_we | dir_we[NH+NS+i]);
    assign eng_huff_addr[i] = (dir_re[NH+NS+i] | dir_we[NH+NS+i]) ?
        FAW'(dir_addr[NH+NS+i]) : traffic_addr;
    assign eng_huff_wdata[i] = dir_we[NH+NS+i] ? FW'(dir_wdata[NH+NS+i]) : traffic_wdata;
    assign mem_active[NH+NS+i] = mem_huff_cs[i];
    assign eng_active[NH+NS+i] = eng_huff_cs[i];

    `CMB_FAULT_DISPATCH(NH + NS + i, FW + 1)
    `CMB_SPARE_FORCE(NH + NS + i, FW + 1, dut.g_huff[i].u_collar)
  end

  // access window of each macro during POST
  always @(posedge clk) begin
    if (rst_n && !mem_ready) begin
      for (int m = 0; m < NM; m++) begin
        if (mem_active[m]) begin
          if (first_access[m] < 0) first_access[m] = longint'(cycle);
          last_access[m] = longint'(cycle);
        end
      end
    end
  end

  // A retry is a single-cycle pulse, so a level held for two cycles is an error
  // rather than two retries.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int s = 0; s < NSTREAM; s++) begin
        if (job_retry[s] === 1'b1) begin
          retry_count[s]++;
          if (retry_last[s]) fail($sformatf("job_retry_o[%0d] high for two cycles", s));
        end
      end
      retry_last <= job_retry;
      if (!fault_x_seen && $isunknown({mce, stream_fence, job_retry})) begin
        fault_x_seen = 1'b1;
        fail($sformatf(
             "mce_o %b, stream_fence_o %b or job_retry_o %b unknown", mce, stream_fence, job_retry
             ));
      end
    end else begin
      retry_last <= '0;
    end
  end

  // Raises of mce_o, irq_o and stream_fence_o since rzero, with the cycle of the
  // first of each, and the cycle in which each register write completed.
  int unsigned mce_rises;
  int unsigned irq_rises;
  int unsigned fence_rises;
  longint rise_at[3];
  longint fall_at[3];
  longint raise_offset[4][3];
  longint fall_lag[4][3];
  logic mce_q;
  logic irq_q;
  logic [NSTREAM-1:0] fence_q;
  longint write_at[int];

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (mce === 1'b1 && mce_q !== 1'b1) begin
        mce_rises++;
        if (rise_at[0] < 0) rise_at[0] = cycle;
      end
      if (irq === 1'b1 && irq_q !== 1'b1) begin
        irq_rises++;
        if (rise_at[1] < 0) rise_at[1] = cycle;
      end
      if ((stream_fence & ~fence_q) !== '0) begin
        fence_rises++;
        if (rise_at[2] < 0) rise_at[2] = cycle;
      end
      if (mce !== 1'b1 && mce_q === 1'b1) fall_at[0] = cycle;
      if (irq !== 1'b1 && irq_q === 1'b1) fall_at[1] = cycle;
      if ((~stream_fence & fence_q) !== '0) fall_at[2] = cycle;
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) begin
        write_at[int'(paddr)] = cycle;
      end
    end
    mce_q   = mce;
    irq_q   = irq;
    fence_q = stream_fence;
  end

  // The tester's words on the two macros of one stream, against the arrival of the
  // stream's fence. A macro op in a cycle without the engine's op on that port is the
  // tester's, which holds because these macros carry no remap. Cycles are sampled
  // 1 ps after the rising edge, once every output of the edge has settled.
  localparam int unsigned FW_SLACK = 2;
  localparam int unsigned FW_WORD_LIMIT = 64;
  localparam int FW_NONE = -100;

  typedef enum int {
    WORD_IDLE,
    WORD_R1,
    WORD_W1,
    WORD_R2,
    WORD_DONE
  } word_e;

  bit fw_on;
  int unsigned fw_first;
  int unsigned fw_stream;
  word_e fw_word[2];
  logic [HAW-1:0] fw_row[2];
  longint fw_r1[2];
  longint fw_w1[2];
  longint fw_w2[2];
  logic [HW:0] fw_data[2];
  bit fw_data_due[2];
  bit fw_check_due[2];
  bit fw_fenced;
  longint fw_fence_at;
  longint fw_lift_at;
  int fw_offset[2];
  int clear_offset_seen = -1000;
  longint fw_dropped_at[2];
  longint fw_landed_at[2];
  bit [31:0] fw_hits;
  int unsigned fw_inside;

  function automatic void fw_arm(int unsigned m);
    fw_on = 1'b1;
    fw_first = m & ~32'd1;
    fw_stream = m / 2;
    fw_fenced = stream_fence[fw_stream] === 1'b1;
    fw_fence_at = -1;
    fw_lift_at = -1;
    for (int k = 0; k < 2; k++) begin
      fw_word[k] = WORD_IDLE;
      fw_r1[k] = -1;
      fw_w1[k] = -1;
      fw_w2[k] = -1;
      fw_data_due[k] = 1'b0;
      fw_check_due[k] = 1'b0;
      fw_offset[k] = FW_NONE;
      fw_dropped_at[k] = -1;
      fw_landed_at[k] = -1;
    end
  endfunction

  function automatic void fw_ops(int k);
    int unsigned i;
    bit blocked;
    i = fw_first + k;
    blocked = fw_fence_at >= 0 && fw_lift_at < 0 && cycle > fw_fence_at + 1;

    // read data of R1 and R2, valid in the cycle after the read
    if (fw_data_due[k]) begin
      fw_data[k] = mem_hist_rdata[i];
      fw_data_due[k] = 1'b0;
    end
    if (fw_check_due[k]) begin
      fw_check_due[k] = 1'b0;
      if (mem_hist_rdata[i] !== ~fw_data[k]) begin
        fail($sformatf(
             "macro %0d row %0d: R2 read %h after R1 read %h",
             i,
             fw_row[k],
             mem_hist_rdata[i],
             fw_data[k]
             ));
      end
    end

    if (mem_hist_re[i] === 1'b1 && eng_hist_re[i] !== 1'b1) begin
      if (fw_word[k] == WORD_W1 && mem_hist_raddr[i] == fw_row[k]) begin
        fw_word[k] = WORD_R2;
        fw_check_due[k] = 1'b1;
      end else begin
        if (fw_word[k] == WORD_W1 || fw_word[k] == WORD_R2) begin
          fail($sformatf("macro %0d: tester left row %0d between W1 and W2", i, fw_row[k]));
        end
        if (blocked) begin
          fail($sformatf(
               "macro %0d: tester read of row %0d %0d cycles after the fence of stream %0d",
               i,
               mem_hist_raddr[i],
               cycle - fw_fence_at,
               fw_stream
               ));
        end
        fw_word[k] = WORD_R1;
        fw_row[k] = mem_hist_raddr[i];
        fw_r1[k] = cycle;
        fw_w1[k] = -1;
        fw_w2[k] = -1;
        fw_data_due[k] = 1'b1;
      end
    end

    if (mem_hist_we[i] === 1'b1 && eng_hist_we[i] !== 1'b1) begin
      if (fw_word[k] == WORD_R1 && mem_hist_waddr[i] == fw_row[k]) begin
        if (blocked) begin
          fail($sformatf(
               "macro %0d: W1 of row %0d %0d cycles after the fence",
               i,
               fw_row[k],
               cycle - fw_fence_at
               ));
        end
        if (mem_hist_wdata[i] !== ~fw_data[k]) begin
          fail($sformatf(
               "macro %0d row %0d: W1 writes %h after R1 read %h",
               i,
               fw_row[k],
               mem_hist_wdata[i],
               fw_data[k]
               ));
        end
        fw_word[k] = WORD_W1;
        fw_w1[k]   = cycle;
      end else if (fw_word[k] == WORD_R2 && mem_hist_waddr[i] == fw_row[k]) begin
        if (mem_hist_wdata[i] !== fw_data[k]) begin
          fail($sformatf(
               "macro %0d row %0d: W2 writes %h, R1 read %h",
               i,
               fw_row[k],
               mem_hist_wdata[i],
               fw_data[k]
               ));
        end
        fw_word[k] = WORD_DONE;
        fw_w2[k]   = cycle;
      end else begin
        fail($sformatf("macro %0d: tester write of row %0d outside a word", i, mem_hist_waddr[i]));
      end
    end
  endfunction

  // An open word holds the collar in transparent mode, which serves the engine,
  // up to W2, and the collar drops from the next cycle. Every other collar of the
  // stream may drop engine accesses from the fence, and must within FW_SLACK
  // cycles, which leaves room for the registered stop of a word before its W1.
  function automatic fw_state_e fw_collar(int k);
    if (fw_fence_at < 0) return FW_SERVED;
    if (fw_lift_at >= 0) return cycle <= fw_lift_at + FW_SLACK ? FW_EITHER : FW_SERVED;
    if (fw_word[k] == WORD_W1 || fw_word[k] == WORD_R2) return FW_SERVED;
    if (fw_word[k] == WORD_DONE && fw_w2[k] >= fw_fence_at) begin
      return fw_w2[k] == cycle ? FW_SERVED : FW_DROPPED;
    end
    return cycle <= fw_fence_at + FW_SLACK ? FW_EITHER : FW_DROPPED;
  endfunction

  // Wait out the edge only while armed, because a timed wait in every cycle slows
  // the Verilated testbench down.
  always @(posedge clk) begin
    if (fw_on) #1;
    if (rst_n === 1'b1 && fw_on) begin
      for (int k = 0; k < 2; k++) fw_ops(k);

      // fence and lift of the stream
      if (stream_fence[fw_stream] === 1'b1 && !fw_fenced && fw_fence_at < 0) begin
        fw_fence_at = cycle;
        for (int k = 0; k < 2; k++) begin
          if (fw_word[k] == WORD_W1 || fw_word[k] == WORD_R2 ||
              (fw_word[k] == WORD_DONE && fw_w2[k] == cycle)) begin
            fw_offset[k] = int'(cycle - fw_w1[k]);
          end
        end
      end
      if (stream_fence[fw_stream] !== 1'b1 && fw_fenced && fw_fence_at >= 0 && fw_lift_at < 0) begin
        fw_lift_at = cycle;
      end
      fw_fenced = stream_fence[fw_stream] === 1'b1;

      for (int k = 0; k < 2; k++) begin
        int unsigned i;
        bit landed;
        i = fw_first + k;
        fw_state[i] = fw_collar(k);
        if (eng_hist_we[i] === 1'b1) begin
          landed = mem_hist_we[i] === 1'b1 && mem_hist_waddr[i] === eng_hist_waddr[i] &&
              mem_hist_wdata[i] === {eng_hist_wdata[i][HW-1], eng_hist_wdata[i]};
          if (!landed && fw_fence_at >= 0 && fw_lift_at < 0 && fw_dropped_at[k] < 0) begin
            fw_dropped_at[k] = cycle;
          end
          if (landed && fw_fence_at >= 0 && fw_lift_at < 0) fw_landed_at[k] = cycle;
          if (landed && fw_state[i] == FW_DROPPED) begin
            fail($sformatf(
                 "macro %0d: engine write of row %0d reached the macro %0d cycles after the fence",
                 i,
                 eng_hist_waddr[i],
                 cycle - fw_fence_at
                 ));
          end
        end
      end
    end
  end

  // Tester words on the history macros, and on the two macros of one stream
  // around the quiesce window of a software run on one of them, hw_macro. The
  // acknowledge comes hw_grant cycles after the request, and ecc_ue_i of hw_macro
  // pulses hw_ue_at cycles from the first cycle g with the acknowledge high. From
  // g+2 to the drop of the request no word may start on either macro, and only a
  // word whose W1 was accepted by g+1 may go on. The engine leaves every history
  // macro idle, so each macro op is a test op, and the run's March is told from
  // the tester by its first op, the write of zero to row 0. The words are
  // followed from before the sweep starts, so that none is met halfway.
  bit hw_track;
  bit hw_on;
  int unsigned hw_macro;
  int unsigned hw_first;
  int hw_ue_at;
  int unsigned hw_grant;
  bit hw_ue_sent;
  longint hw_req_at;
  longint hw_grant_at;
  longint hw_drop_at;
  word_e hw_word[NH];
  logic [HAW-1:0] hw_row[NH];
  logic [HW:0] hw_data[NH];
  bit hw_data_due[NH];
  longint hw_r1[NH];
  longint hw_march_at;
  int unsigned hw_reads;
  int unsigned hw_writes;
  int unsigned hw_ran_on;
  int unsigned hw_dropped;
  int unsigned hw_delay_kept;

  function automatic void hw_follow(bit on);
    hw_track = on;
    for (int i = 0; i < NH; i++) begin
      hw_word[i] = WORD_IDLE;
      hw_data_due[i] = 1'b0;
      hw_r1[i] = -1;
    end
  endfunction

  function automatic void hw_arm(int unsigned m, int ue_at, int unsigned grant);
    if (!hw_track) fail("a window's hold is checked only while the tester's words are followed");
    hw_on = 1'b1;
    hw_macro = m;
    hw_first = m & ~32'd1;
    hw_ue_at = ue_at;
    hw_grant = grant;
    hw_ue_sent = 1'b0;
    hw_req_at = -1;
    hw_grant_at = -1;
    hw_drop_at = -1;
    hw_march_at = -1;
    hw_reads = 0;
    hw_writes = 0;
    hw_ran_on = 0;
    hw_dropped = 0;
    hw_delay_kept = u_jobs.delay;
    u_jobs.set_delay(grant - 3);
  endfunction

  function automatic void hw_ops(int unsigned i);
    bit window;
    bit held;
    bit march;
    window = hw_on && hw_grant_at >= 0 && hw_drop_at < 0 && i / 2 == hw_first / 2;
    held = window && cycle > hw_grant_at + 1;
    march = window && hw_march_at >= 0 && i == hw_macro;

    if (hw_data_due[i]) begin
      hw_data[i] = mem_hist_rdata[i];
      hw_data_due[i] = 1'b0;
    end
    if (eng_hist_re[i] !== 1'b0 || eng_hist_we[i] !== 1'b0) begin
      fail($sformatf("macro %0d: engine access while the tester's words are followed", i));
    end

    if (mem_hist_re[i] === 1'b1) begin
      if (march) begin
        hw_reads++;
      end else if (hw_word[i] == WORD_W1 && mem_hist_raddr[i] == hw_row[i]) begin
        hw_word[i] = WORD_R2;
      end else begin
        if (hw_word[i] == WORD_W1 || hw_word[i] == WORD_R2) begin
          fail($sformatf("macro %0d: tester left row %0d between W1 and W2", i, hw_row[i]));
        end
        if (held) begin
          fail($sformatf("macro %0d: tester R1 of row %0d in cycle g+%0d, after the window's hold",
                         i, mem_hist_raddr[i], cycle - hw_grant_at));
        end
        hw_word[i] = WORD_R1;
        hw_row[i] = mem_hist_raddr[i];
        hw_r1[i] = cycle;
        hw_data_due[i] = 1'b1;
      end
    end

    if (mem_hist_we[i] === 1'b1) begin
      if (march) begin
        hw_writes++;
      end else if (hw_word[i] == WORD_R1 && !hw_data_due[i] && mem_hist_waddr[i] == hw_row[i] &&
                   mem_hist_wdata[i] === ~hw_data[i]) begin
        if (held) begin
          fail($sformatf("macro %0d: tester W1 of row %0d in cycle g+%0d, after the window's hold",
                         i, hw_row[i], cycle - hw_grant_at));
        end else if (window) begin
          hw_ran_on++;
        end
        hw_word[i] = WORD_W1;
      end else if (hw_word[i] == WORD_R2 && mem_hist_waddr[i] == hw_row[i] &&
                   mem_hist_wdata[i] === hw_data[i]) begin
        hw_word[i] = WORD_DONE;
      end else if (window && i == hw_macro && mem_hist_waddr[i] == '0 && mem_hist_wdata[i] === '0) begin
        if (hw_word[i] == WORD_W1 || hw_word[i] == WORD_R2) begin
          fail($sformatf("macro %0d: March began with row %0d between W1 and W2", i, hw_row[i]));
        end
        if (hw_word[i] == WORD_R1) hw_dropped++;
        hw_word[i]  = WORD_IDLE;
        hw_march_at = cycle;
        hw_writes   = 1;
      end else begin
        fail($sformatf(
             "macro %0d: write of %h to row %0d outside a word in cycle %0d", i, mem_hist_wdata[i],
             mem_hist_waddr[i], cycle));
      end
    end
  endfunction

  // sampled at the falling edge, once every op of the cycle has settled
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      if (hw_track) hw_follow(1'b1);
    end else if (hw_track) begin
      if (hw_on) begin
        if (hw_req_at < 0 && qsc_req === 1'b1) hw_req_at = cycle;
        if (hw_req_at >= 0 && !hw_ue_sent &&
            cycle == hw_req_at + longint'(hw_grant) + longint'(hw_ue_at) - 1) begin
          u_ecc.uncorrectable(hw_macro);
          hw_ue_sent = 1'b1;
        end
        if (hw_req_at >= 0 && hw_grant_at < 0 && qsc_ack === 1'b1) begin
          hw_grant_at = cycle;
          if (cycle != hw_req_at + longint'(hw_grant)) begin
            fail($sformatf("acknowledge %0d cycles after the request, expected %0d",
                           cycle - hw_req_at, hw_grant));
          end
        end
        if (hw_grant_at >= 0 && hw_drop_at < 0 && qsc_req !== 1'b1) begin
          hw_drop_at = cycle;
          $display("macro %0d: ecc_ue_i at g%s%0d, March from g+%0d, drop at g+%0d, last R1 at g%s%0d on %0d and g%s%0d on %0d, %0d words run on, %0d dropped",
                   hw_macro, hw_ue_at < 0 ? "" : "+", hw_ue_at, hw_march_at - hw_grant_at,
                   cycle - hw_grant_at, hw_r1[hw_first] < hw_grant_at ? "" : "+",
                   hw_r1[hw_first] - hw_grant_at, hw_first,
                   hw_r1[hw_first+1] < hw_grant_at ? "" : "+", hw_r1[hw_first+1] - hw_grant_at,
                   hw_first + 1, hw_ran_on, hw_dropped);
        end
      end
      for (int unsigned i = 0; i < NH; i++) hw_ops(i);
    end
  end

  task automatic hold_window_end(int unsigned reads, int unsigned writes, longint limit);
    longint start;
    start = cycle;
    while (hw_drop_at < 0 && cycle - start <= limit) @(posedge clk);
    if (hw_req_at < 0) fail("no quiesce request seen");
    else if (hw_grant_at < 0) fail("no acknowledge seen");
    else if (hw_drop_at < 0) fail($sformatf("request not dropped within %0d cycles", limit));
    else if (!hw_ue_sent) fail("ecc_ue_i pulse not sent");
    else if (hw_march_at < 0) fail($sformatf("no March write of row 0 on macro %0d", hw_macro));
    else if (hw_reads != reads || hw_writes != writes) begin
      fail($sformatf("macro %0d: %0d reads and %0d writes in the window, the March makes %0d and %0d",
                     hw_macro, hw_reads, hw_writes, reads, writes));
    end
    hw_on = 1'b0;
    u_jobs.set_delay(hw_delay_kept);
  endtask

  // Move the next rising TCK edge to offset_ps after a rising clk_i edge, between
  // scans.
  task automatic tck_align(int unsigned offset_ps);
    longint rise_at;
    longint target;
    @(negedge tck);
    rise_at = longint'($time) + longint'(u_tap.half_period_ps);
    @(posedge clk);
    target = longint'($time) + longint'(offset_ps);
    while (target <= rise_at) target += 2 * CLK_HALF_PS;
    u_tap.delay_rise(int'(target - rise_at));
  endtask

  function automatic void tap_gap(int unsigned cycles);
    if (u_tap.gap_overruns != 0) begin
      fail($sformatf("%0d stays in Run-Test/Idle longer than %0d TCK cycles", u_tap.gap_overruns,
                     u_tap.exact_gap));
    end
    if (u_tap.gap_misses != 0) begin
      fail($sformatf("%0d stays in Run-Test/Idle between scans not %0d TCK cycles long",
                     u_tap.gap_misses, u_tap.exact_gap));
    end
    if (u_tap.exact_gap != 0) begin
      $display("%0d of %0d scans left Run-Test/Idle after exactly %0d TCK cycles",
               u_tap.gaps_taken - u_tap.gap_misses, u_tap.gaps_taken, u_tap.exact_gap);
    end
    u_tap.set_gap(cycles);
  endfunction

  // ports held quiet while rst_ni is low
  always @(posedge clk) begin
    if (rst_n === 1'b0 && cycle > 2) begin
      if (pready !== 1'b0) fail("pready_o is not low while rst_ni is low");
      if (mce !== 1'b0 || stream_fence !== '0 || job_retry !== '0) begin
        fail($sformatf(
             "mce_o %b, stream_fence_o %h, job_retry_o %h while rst_ni is low",
             mce,
             stream_fence,
             job_retry
             ));
      end
      if (mem_active !== '0)
        fail($sformatf("macro ports %h active while rst_ni is low", mem_active));
      if (eng_hist_rdata !== '0 || eng_hash_rdata !== '0 || eng_huff_rdata !== '0) begin
        fail("engine read data is not zero while rst_ni is low");
      end
      if (fuse_req !== 1'b0) fail("fuse_req_o is high while rst_ni is low");
    end
  end

  // cycle trace of the bus ports, +trace
  bit trace;

  always @(negedge clk) begin
    if (trace) begin
      $display(
          "%0d rst %b apb %b%b%b %h %h ready %b err %b rdata %h fuse %b %0d %b irq %b ready %b",
          cycle, rst_n, psel, penable, pwrite, paddr, pwdata, pready, pslverr, prdata, fuse_req,
          fuse_addr, fuse_ack, irq, mem_ready);
    end
  end

  // checks
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    $display("ERROR %0t ps, command %0d: %s", $time, command_count, what);
  endfunction

  function automatic void check_value(logic [255:0] seen, logic [255:0] expected,
                                      logic [255:0] care, string what);
    if (((seen ^ expected) & care) !== '0) begin
      fail($sformatf("%s: expected %h care %h seen %h", what, expected, care, seen));
    end
  endfunction

  // commands
  int fd;

  function automatic bit read_args(int n);
    for (int i = 0; i < n; i++) begin
      if ($fscanf(fd, "%h", arg[i]) != 1) begin
        fail("stimulus ends inside a command");
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic dispatch(macro_op_e op, int unsigned macro);
    macro_op  = op;
    macro_sel = macro;
    ->macro_event;
    #1;
  endtask

  task automatic reset_pulse(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    for (int m = 0; m < NM; m++) begin
      if (traffic_on[m]) dispatch(OP_TRAFFIC_STOP, m);
      dispatch(OP_FORGET, m);
      first_access[m] = -1;
      last_access[m]  = -1;
    end
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           bit expected_err);
    bit err;
    #1;
    u_apb.write_strb(addr, data, strb, err);
    if (err !== expected_err) begin
      fail($sformatf(
           "write %h data %h strobe %h: pslverr %0d, expected %0d",
           addr,
           data,
           strb,
           err,
           expected_err
           ));
    end
  endtask

  // Each transfer starts 1 ps after the edge, because under Verilator the previous
  // transfer's psel_o <= 0 would otherwise win over the next setup.
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit err);
    #1;
    u_apb.read(addr, data, err);
  endtask

  task automatic wait_ready(longint limit, bit report);
    longint taken;
    while (mem_ready !== 1'b1 && cycle - release_cycle < limit) @(posedge clk);
    taken = cycle - release_cycle;
    if (mem_ready !== 1'b1) begin
      fail($sformatf("mem_ready_o not seen within %0d cycles of reset release", limit));
    end else if (report) begin
      $display("POST cycles from reset release to mem_ready_o: %0d (requirement %0d)", taken,
               POST_REQUIREMENT);
      if (taken > longint'(POST_REQUIREMENT)) begin
        fail($sformatf("POST took %0d cycles, above %0d", taken, POST_REQUIREMENT));
      end
    end
  endtask

  task automatic poll(logic [11:0] addr, logic [31:0] care, logic [31:0] value, longint limit);
    logic [31:0] data;
    bit err;
    longint start;
    start = cycle;
    forever begin
      apb_read(addr, data, err);
      if (err) begin
        fail($sformatf("poll of %h answered with pslverr", addr));
        return;
      end
      if ((data & care) == value) return;
      if (cycle - start > limit) begin
        fail($sformatf(
             "poll of %h: %h & %h not %h within %0d cycles", addr, data, care, value, limit));
        return;
      end
    end
  endtask

  task automatic wait_irq(longint limit);
    longint start;
    start = cycle;
    while (irq !== 1'b1 && cycle - start <= limit) @(posedge clk);
    if (irq !== 1'b1) fail($sformatf("irq_o not seen within %0d cycles", limit));
  endtask

  task automatic engine_write(int unsigned m, logic [11:0] row, logic [127:0] data);
    @(posedge clk);
    dir_we[m] <= 1'b1;
    dir_addr[m] <= row;
    dir_wdata[m] <= data;
    @(posedge clk);
    dir_we[m] <= 1'b0;
  endtask

  task automatic engine_read(int unsigned m, logic [11:0] row, logic [127:0] expected);
    logic [127:0] seen;
    @(posedge clk);
    dir_re[m]   <= 1'b1;
    dir_addr[m] <= row;
    @(posedge clk);
    dir_re[m] <= 1'b0;
    @(posedge clk);
    if (m < NH) seen = 128'(eng_hist_rdata[m]);
    else if (m < NH + NS) seen = 128'(eng_hash_rdata[m-NH]);
    else seen = 128'(eng_huff_rdata[m-NH-NS]);
    check_value(256'(seen), 256'(expected), '1, $sformatf("engine read of macro %0d row %0d", m, row
                ));
  endtask

  // Directed engine ops on one macro, one a cycle. Each entry is an op (0 idle,
  // 1 write, 2 read, 3 read and write of the same row), the row, the write data
  // and the expected read data.
  task automatic engine_sequence(int unsigned m, int unsigned count);
    logic [127:0] seen;
    int unsigned op[$];
    logic [11:0] row[$];
    logic [127:0] wdata[$];
    logic [127:0] expected[$];
    for (int unsigned i = 0; i < count; i++) begin
      if (!read_args(4)) return;
      op.push_back(int'(arg[0]));
      row.push_back(arg[1][11:0]);
      wdata.push_back(arg[2][127:0]);
      expected.push_back(arg[3][127:0]);
    end
    for (int unsigned i = 0; i < count + 2; i++) begin
      @(posedge clk);
      if (i >= 2 && op[i-2][1]) begin
        if (m < NH) seen = 128'(eng_hist_rdata[m]);
        else if (m < NH + NS) seen = 128'(eng_hash_rdata[m-NH]);
        else seen = 128'(eng_huff_rdata[m-NH-NS]);
        check_value(256'(seen), 256'(expected[i-2]), '1, $sformatf(
                    "engine read %0d of the sequence on macro %0d row %0d", i - 2, m, row[i-2]));
      end
      if (i < count) begin
        dir_re[m] <= op[i][1];
        dir_we[m] <= op[i][0];
        dir_addr[m] <= row[i];
        dir_wdata[m] <= wdata[i];
      end else begin
        dir_re[m] <= 1'b0;
        dir_we[m] <= 1'b0;
      end
    end
  endtask

  // A read that met a reset is not checked, and the loop ends at the reset.
  task automatic background_loop();
    logic [31:0] data;
    bit err;
    int unsigned resets;
    background_busy = 1'b1;
    while (background_on && rst_n === 1'b1) begin
      resets = reset_count;
      apb_read(background_addr, data, err);
      if (resets == reset_count && rst_n === 1'b1) begin
        background_reads++;
        if (err || ((data ^ background_value) & background_care) != 0) begin
          fail($sformatf(
               "background read of %h: %h (error %0d), expected %h under %h",
               background_addr,
               data,
               err,
               background_value,
               background_care
               ));
        end
      end
      @(posedge clk);
    end
    $display("background reads of %h checked: %0d", background_addr, background_reads);
    background_on   = 1'b0;
    background_busy = 1'b0;
  endtask

  task automatic background_start(logic [11:0] addr, logic [31:0] value, logic [31:0] care);
    background_addr = addr;
    background_value = value;
    background_care = care;
    background_reads = 0;
    background_on = 1'b1;
    fork
      background_loop();
    join_none
    #1;
  endtask

  task automatic background_stop();
    background_on = 1'b0;
    while (background_busy) @(posedge clk);
  endtask

  // The capture is taken at the TCK edge that leaves Capture-DR, so the
  // history is copied there and the value checked once shifted out.
  task automatic snap_scan_loop(int len, logic [255:0] din, int pos, longint window);
    logic [255:0] dout;
    longint held_at[256];
    longint captured_at;
    logic [7:0] value;
    snap_scan_busy = 1'b1;
    while (snap_scan_on) begin
      u_tap.enter_dr();
      held_at = status_held_at;
      captured_at = cycle;
      for (int i = 0; i < len; i++) u_tap.clock(i == len - 1, din[i], dout[i]);
      u_tap.leave();
      value = dout[pos+3+:8];
      if (dout[pos+12] === 1'b1) begin
        snap_scans++;
        if ($isunknown(value) || held_at[value] < 0 || captured_at - held_at[value] > window) begin
          fail($sformatf("status capture %0d: bits 10:3 %b not held in the last %0d cycles",
                         snap_scans, value, window));
        end else if (captured_at - held_at[value] > snap_age_max) begin
          snap_age_max = captured_at - held_at[value];
        end
      end
    end
    snap_scan_busy = 1'b0;
  endtask

  task automatic snap_scan_start(int len, logic [255:0] din, int pos, longint window);
    snap_scans = 0;
    snap_age_max = 0;
    snap_period = 0;
    snap_offset_max = 0;
    snap_loads = 0;
    snap_scan_on = 1'b1;
    fork
      snap_scan_loop(len, din, pos, window);
    join_none
    #1;
  endtask

  task automatic snap_scan_stop();
    snap_scan_on = 1'b0;
    while (snap_scan_busy) @(posedge clk);
    $display("status scans checked: %0d, oldest snapshot %0d cycles, load period %0d cycles",
             snap_scans, snap_age_max, snap_period);
    $display("reset offsets 0 to %0d", snap_offset_max);
    if (snap_scans == 0) fail("no status capture with SNAP_VALID set");
    if (longint'(snap_offset_max) + 1 < snap_period) begin
      fail($sformatf("reset offsets up to %0d do not cover the load period of %0d cycles",
                     snap_offset_max, snap_period));
    end
  endtask

  // wait for a load of the bridge's status hold register, then offset cycles
  task automatic snap_wait(int unsigned offset, longint limit);
    int unsigned loads;
    longint start;
    loads = snap_loads;
    start = cycle;
    while (snap_loads == loads && cycle - start < limit) @(posedge clk);
    if (snap_loads == loads) fail($sformatf("no status snapshot loaded within %0d cycles", limit));
    repeat (offset) @(posedge clk);
    if (offset > snap_offset_max) snap_offset_max = offset;
  endtask

  // rst_ni alone in mid-traffic. A TAP access is launched pre cycles before the
  // assertion (none when first_len is 0). While rst_ni is low the TAP is taken to
  // Exit2-DR with the next access shifted in, so that its Update-DR and an APB
  // access fall in the first cycle after the release.
  task automatic reset_accesses(int unsigned pre, int unsigned cycles, int first_len,
                                logic [255:0] first_din, int len, logic [255:0] din,
                                bit write, logic [11:0] addr, logic [31:0] data,
                                bit expected_err, logic [31:0] expected, logic [31:0] care);
    logic out;
    logic [31:0] rdata;
    bit err;
    if (first_len > 0) begin
      u_tap.clock(1'b1, 1'b0, out);
      u_tap.clock(1'b0, 1'b0, out);
      u_tap.clock(1'b0, 1'b0, out);
      shift_bits(first_len, first_din);
      u_tap.clock(1'b1, 1'b0, out);
      u_tap.clock(1'b0, 1'b0, out);
    end
    repeat (pre) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    for (int m = 0; m < NM; m++) begin
      if (traffic_on[m]) dispatch(OP_TRAFFIC_STOP, m);
      dispatch(OP_FORGET, m);
      first_access[m] = -1;
      last_access[m]  = -1;
    end
    repeat (cycles) @(posedge clk);

    u_tap.clock(1'b1, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    shift_bits(len, din);
    u_tap.clock(1'b0, 1'b0, out);
    u_tap.clock(1'b1, 1'b0, out);
    while (background_busy) @(posedge clk);

    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    fork
      begin
        if (write) u_apb.write(addr, data, err);
        else u_apb.read(addr, rdata, err);
        if (err !== expected_err) begin
          fail($sformatf(
               "APB access of %h in the first cycle after reset release: pslverr %0d, expected %0d",
               addr,
               err,
               expected_err
               ));
        end
        if (!write && ((rdata ^ expected) & care) != 0) begin
          fail($sformatf(
               "APB read of %h in the first cycle after reset release: %h, expected %h under %h",
               addr,
               rdata,
               expected,
               care
               ));
        end
      end
      u_tap.clock(1'b1, 1'b0, out);
    join
    u_tap.clock(1'b0, 1'b0, out);
    @(posedge clk);
  endtask

  // rst_ni at a cycle offset from the R1 of a transparent word. A macro read or
  // write in a cycle without an engine one is the tester's. With no engine write
  // to the range, its reads alternate R1 and R2 and its writes W1 and W2. The
  // reset falls at the negative edge offset cycles after the edge of R1.
  task automatic reset_tt_window(int unsigned m, logic [31:0] ctrl, int unsigned word,
                                 int unsigned offset, int unsigned cycles, longint limit);
    bit err;
    bit found;
    int unsigned reads;
    int unsigned writes;
    longint start;
    longint first;
    longint complement;
    longint restore;
    logic [31:0] status;
    int unsigned resets;
    reads = 0;
    writes = 0;
    found = 1'b0;
    complement = -1;
    restore = -1;
    start = cycle;
    resets = reset_count;

    // the APB side runs on and is cut by the reset
    fork
      begin
        #1;
        u_apb.write(TT_CTRL, ctrl, err);
        if (err && resets == reset_count) fail("TT_CTRL write refused");
        u_apb.read(TT_STATUS, status, err);
        if (!err && resets == reset_count && status[0] === 1'b1 && status[8:4] !== 5'(m)) begin
          fail($sformatf("TT_STATUS %h does not show macro %0d under test", status, m));
        end
      end
    join_none

    while (!found && cycle - start < limit) begin
      @(posedge clk);
      if (mem_hist_re[m] === 1'b1 && eng_hist_re[m] !== 1'b1) begin
        if (reads == 2 * word) begin
          found = 1'b1;
          first = cycle;
        end
        reads++;
      end
      if (mem_hist_we[m] === 1'b1 && eng_hist_we[m] !== 1'b1) writes++;
    end
    if (!found || writes != 2 * word) begin
      fail($sformatf("no R1 of word %0d on macro %0d within %0d cycles (%0d tester writes)", word,
                     m, limit, writes));
    end else begin
      for (int unsigned i = 0; i < offset; i++) begin
        @(posedge clk);
        if (mem_hist_we[m] === 1'b1 && eng_hist_we[m] !== 1'b1) begin
          if (complement < 0) complement = cycle - first;
          else if (restore < 0) restore = cycle - first;
        end
      end
    end
    reset_pulse(cycles);
    // -1: not seen before the reset
    $display("macro %0d word %0d: rst_ni %0d cycles after R1, W1 at %0d, W2 at %0d", m, word,
             offset, complement, restore);
  endtask

  // fence pins and retry counts, and stream_fence_o against a read of FENCE
  task automatic check_fence();
    logic [31:0] data;
    bit err;
    if (!read_args(NSTREAM + 2)) return;
    if (stream_fence !== arg[0][NSTREAM-1:0]) begin
      fail($sformatf("stream_fence_o is %b, expected %b", stream_fence, arg[0][NSTREAM-1:0]));
    end
    if (mce !== arg[1][0]) fail($sformatf("mce_o is %b, expected %b", mce, arg[1][0]));
    for (int s = 0; s < NSTREAM; s++) begin
      if (retry_count[s] != int'(arg[s+2])) begin
        fail($sformatf(
             "stream %0d: %0d job_retry_o pulses, expected %0d", s, retry_count[s], arg[s+2]));
      end
    end
    apb_read(FENCE, data, err);
    if (err || data[NSTREAM-1:0] !== stream_fence) begin
      fail($sformatf("FENCE reads %h, stream_fence_o is %b", data, stream_fence));
    end
  endtask

  function automatic void raise_zero();
    mce_rises   = 0;
    irq_rises   = 0;
    fence_rises = 0;
    for (int r = 0; r < 3; r++) rise_at[r] = -1;
  endfunction

  // Register writes placed at cycle offsets from the raise of mce_o (reference 0),
  // irq_o (1) or stream_fence_o (2). An offset counts from the cycle in which the
  // raise makes the output rise to the cycle in which the write alone would make it
  // fall, so offset 0 is a clear that meets the raise. The calibration run of a
  // slot measures each raise from the start of the command and, with its writes
  // made late, the cycles from the end of each write to the fall of its output.
  // The later runs of the slot place their writes from these and then check where
  // they really fell.
  localparam int OFFSET_BIAS = 'h40;
  localparam int unsigned CALIBRATION_GAP = 16;
  localparam int unsigned FALL_LIMIT = 8;

  task automatic raise_clears();
    int unsigned slot;
    bit calibrate;
    longint limit;
    int unsigned count;
    int unsigned tail;
    int unsigned reference[$];
    int offset[$];
    logic [11:0] addr[$];
    logic [31:0] data[$];
    longint done[$];
    longint targets[$];
    int order[$];
    longint anchor;
    longint target;
    bit err;
    string names[3] = '{"mce_o", "irq_o", "stream_fence_o"};
    if (!read_args(4)) return;
    slot = int'(arg[0]);
    calibrate = arg[1][0];
    limit = longint'(arg[2]);
    count = int'(arg[3]);
    for (int n = 0; n < int'(count); n++) begin
      if (!read_args(4)) return;
      reference.push_back(int'(arg[0]));
      offset.push_back(int'(arg[1]) - OFFSET_BIAS);
      addr.push_back(arg[2][11:0]);
      data.push_back(arg[3][31:0]);
    end
    if (!read_args(1)) return;
    tail = int'(arg[0]);
    #1;
    anchor = cycle;

    if (calibrate) begin
      while ((rise_at[0] < 0 || rise_at[1] < 0 || rise_at[2] < 0) && cycle - anchor < limit) begin
        @(posedge clk);
        #1;
      end
      for (int r = 0; r < 3; r++) begin
        if (rise_at[r] < 0) fail($sformatf("%s not raised within %0d cycles", names[r], limit));
        raise_offset[slot][r] = rise_at[r] - anchor;
      end
      repeat (CALIBRATION_GAP) @(posedge clk);
      for (int n = 0; n < int'(count); n++) begin
        fall_at[reference[n]] = -1;
        apb_write(addr[n], data[n], 4'hf, 1'b0);
        repeat (FALL_LIMIT) @(posedge clk);
        #1;
        if (!write_at.exists(
                int'(addr[n])
            ) || fall_at[reference[n]] < write_at[int'(addr[n])] - 1) begin
          fail($sformatf("%s did not fall after the write of %h", names[reference[n]], addr[n]));
        end else begin
          fall_lag[slot][reference[n]] = fall_at[reference[n]] - write_at[int'(addr[n])];
        end
      end
      for (int r = 0; r < 3; r++) begin
        $display("slot %0d: %s rose %0d cycles in and fell %0d cycles after the end of its write",
                 slot, names[r], raise_offset[slot][r], fall_lag[slot][r]);
      end
      repeat (tail) @(posedge clk);
      return;
    end

    // in the order of their cycles, each write starting two cycles before it completes
    for (int n = 0; n < int'(count); n++) begin
      targets.push_back(
          anchor + raise_offset[slot][reference[n]] + offset[n] - fall_lag[slot][reference[n]]);
      order.push_back(n);
      done.push_back(-1);
    end
    order.sort() with (targets[item]);
    foreach (order[k]) begin
      int n;
      n = order[k];
      target = targets[n];
      if (cycle > target - 2) begin
        fail($sformatf("write of %h cannot complete in cycle %0d", addr[n], target));
      end
      while (cycle < target - 2) begin
        @(posedge clk);
        #1;
      end
      u_apb.write(addr[n], data[n], err);
      if (err) fail($sformatf("write of %h refused", addr[n]));
      #1;
      done[n] = write_at.exists(int'(addr[n])) ? write_at[int'(addr[n])] : -1;
    end

    while ((rise_at[0] < 0 || rise_at[1] < 0 || rise_at[2] < 0) && cycle - anchor < limit) begin
      @(posedge clk);
      #1;
    end
    repeat (tail) @(posedge clk);
    for (int n = 0; n < int'(count); n++) begin
      longint seen;
      seen = done[n] + fall_lag[slot][reference[n]] - rise_at[reference[n]];
      $display("write of %h placed %0d cycles after the raise of %s", addr[n], seen,
               names[reference[n]]);
      clear_offset_seen = int'(seen);
      if (rise_at[reference[n]] < 0 || seen != longint'(offset[n])) begin
        fail($sformatf(
             "write of %h fell %0d cycles after the raise of %s, planned %0d",
             addr[n],
             seen,
             names[reference[n]],
             offset[n]
             ));
      end
    end
  endtask

  task automatic raise_check(int unsigned mce_expected, int unsigned irq_low, int unsigned irq_high,
                             int unsigned fence_expected);
    $display("raises: mce_o %0d, irq_o %0d, stream_fence_o %0d", mce_rises, irq_rises, fence_rises);
    if (mce_rises != mce_expected) begin
      fail($sformatf("mce_o raised %0d times, expected %0d", mce_rises, mce_expected));
    end
    if (irq_rises < irq_low || irq_rises > irq_high) begin
      fail($sformatf("irq_o raised %0d times, expected %0d to %0d", irq_rises, irq_low, irq_high));
    end
    if (fence_rises != fence_expected) begin
      fail($sformatf("stream_fence_o raised %0d times, expected %0d", fence_rises, fence_expected));
    end
  endtask

  // A fence source written delay cycles after the tester's R1 of one row of macro m,
  // with the monitor armed on the macro's stream.
  task automatic fence_in_window(int unsigned m, logic [31:0] ctrl, logic [HAW-1:0] row,
                                 int unsigned delay, logic [11:0] addr, logic [31:0] data,
                                 longint limit);
    longint start;
    bit found;
    fw_arm(m);
    if (ctrl != 0) apb_write(TT_CTRL, ctrl, 4'hf, 1'b0);
    start = cycle;
    found = 1'b0;
    while (!found && cycle - start < limit) begin
      @(negedge clk);
      found = mem_hist_re[m] === 1'b1 && eng_hist_re[m] !== 1'b1 && mem_hist_raddr[m] == row;
    end
    if (!found) begin
      fail($sformatf("no tester read of row %0d on macro %0d within %0d cycles", row, m, limit));
      return;
    end
    repeat (delay + 1) @(posedge clk);
    apb_write(addr, data, 4'hf, 1'b0);
  endtask

  // the tester's words when the fence arrived, and the word it left
  task automatic fence_window_end(bit expect_fence);
    for (int k = 0; k < 2; k++) begin
      int unsigned i;
      i = fw_first + k;
      if (fw_word[k] == WORD_W1 || fw_word[k] == WORD_R2) begin
        fail($sformatf("macro %0d: row %0d left between W1 and W2", i, fw_row[k]));
      end
      if (fw_fence_at >= 0 && fw_offset[k] != FW_NONE) begin
        $display("macro %0d row %0d: fence %0d cycles after W1, hold window %0d cycles", i,
                 fw_row[k], fw_offset[k], fw_w2[k] - fw_w1[k]);
        if (fw_w2[k] - fw_fence_at > FW_WORD_LIMIT) begin
          fail($sformatf("macro %0d: W2 %0d cycles after the fence", i, fw_w2[k] - fw_fence_at));
        end
        if (fw_offset[k] < 32) fw_hits[fw_offset[k]] = 1'b1;
        fw_inside++;
      end else if (fw_fence_at >= 0 && fw_r1[k] >= 0) begin
        $display("macro %0d row %0d: fence outside the hold window, R1 at %0d%s%s", i, fw_row[k],
                 fw_r1[k] - fw_fence_at, fw_w1[k] < 0 ? ", no W1" : $sformatf
                 (", W1 at %0d", fw_w1[k] - fw_fence_at), fw_w2[k] < 0 ? "" : $sformatf
                 (", W2 at %0d", fw_w2[k] - fw_fence_at));
      end
      if (fw_landed_at[k] >= 0) begin
        $display("macro %0d: last engine write to reach the macro %0d cycles after the %s", i,
                 fw_landed_at[k] - (fw_offset[k] != FW_NONE ? fw_w2[k] : fw_fence_at),
                 fw_offset[k] != FW_NONE ? "W2" : "fence");
      end
      if (fw_dropped_at[k] >= 0) begin
        $display("macro %0d: first dropped engine write %0d cycles after the fence", i,
                 fw_dropped_at[k] - fw_fence_at);
      end
      // the row the tester was on holds the data R1 read
      if (fw_r1[k] >= 0 && !fw_data_due[k]) begin
        arg[1] = 256'(fw_row[k]);
        dispatch(OP_PEEK, i);
        if (peek_value[HW:0] !== fw_data[k]) begin
          fail($sformatf(
               "macro %0d row %0d holds %h, R1 read %h", i, fw_row[k], peek_value[HW:0], fw_data[k]
               ));
        end
      end
    end
    if (expect_fence && fw_fence_at < 0) fail($sformatf("stream %0d not fenced", fw_stream));
  endtask

  task automatic fence_window_cover(int unsigned low, int unsigned high);
    string text;
    text = "";
    for (int o = 0; o < 32; o++) if (fw_hits[o]) text = {text, $sformatf(" %0d", o)};
    $display("fences inside a hold window: %0d, at offsets%s", fw_inside, text);
    for (int unsigned o = low; o <= high; o++) begin
      if (!fw_hits[o]) fail($sformatf("no fence arrived %0d cycles after a W1", o));
    end
  endtask

  task automatic read_never(logic [11:0] addr, logic [31:0] mask, logic [31:0] value,
                            int unsigned count);
    logic [31:0] data;
    bit err;
    for (int unsigned i = 0; i < count; i++) begin
      apb_read(addr, data, err);
      if (err || (data & mask) == value) begin
        fail($sformatf(
             "read %0d of %h gave %h (error %0d), never expected %h under %h",
             i,
             addr,
             data,
             err,
             value,
             mask
             ));
        return;
      end
    end
  endtask

  // polls that must all match within one deadline
  task automatic poll_all(longint deadline, int unsigned count);
    logic [31:0] data;
    logic [255:0] item[3];
    bit err;
    longint start;
    start = cycle;
    for (int n = 0; n < int'(count); n++) begin
      for (int i = 0; i < 3; i++) begin
        if ($fscanf(fd, "%h", item[i]) != 1) begin
          fail("pollall: stimulus ends early");
          return;
        end
      end
      forever begin
        apb_read(item[0][11:0], data, err);
        if (!err && (data & item[1][31:0]) == item[2][31:0]) break;
        if (cycle - start > deadline) begin
          fail($sformatf(
               "%h: %h & %h not %h within %0d cycles",
               item[0][11:0],
               data,
               item[1][31:0],
               item[2][31:0],
               deadline
               ));
          break;
        end
      end
    end
  endtask

  task automatic read_field(logic [11:0] addr, int lsb, int width, logic [31:0] low,
                            logic [31:0] high);
    logic [31:0] data;
    logic [31:0] field;
    bit err;
    apb_read(addr, data, err);
    field = (data >> lsb) & ((32'd1 << width) - 1);
    if (err || field < low || field > high) begin
      fail($sformatf(
           "read of %h: bits %0d+:%0d of %h outside %0d to %0d", addr, lsb, width, data, low, high
           ));
    end
  endtask

  task automatic engine_scan(macro_op_e op, int unsigned m, int lo, int hi, int seed);
    macro_op = op;
    macro_sel = m;
    arg[1] = 256'(lo);
    arg[2] = 256'(hi);
    arg[3] = 256'(seed);
    ->macro_event;
    #1;
    repeat (2) @(posedge clk);
    while (scan_busy[m]) @(posedge clk);
  endtask

  // one transparent pass started by a TT_CTRL write, timed to the TT_PASS interrupt
  task automatic tt_pass_time(logic [31:0] data, longint limit);
    longint start;
    longint taken;
    bit err;
    #1;
    start = cycle;
    u_apb.write_strb(TT_CTRL, data, 4'hf, err);
    if (err) fail("TT_CTRL write refused");
    while (irq !== 1'b1 && cycle - start <= limit) @(posedge clk);
    taken = cycle - start;
    if (irq !== 1'b1) begin
      fail($sformatf("TT_PASS not seen within %0d cycles", limit));
      return;
    end
    $display("tt pass: %0d cycles (requirement %0d)", taken, TT_PASS_REQUIREMENT);
    if (taken > longint'(TT_PASS_REQUIREMENT)) begin
      fail($sformatf("transparent pass took %0d cycles, above %0d", taken, TT_PASS_REQUIREMENT));
    end
  endtask

  // pass counts of a sweep in index order: one higher on a cyclic run of macros
  task automatic tt_rotation(int unsigned rounds);
    logic [31:0] data;
    int unsigned passes[NH];
    int unsigned low;
    int unsigned high;
    int unsigned steps;
    bit err;
    string text;
    text = "";
    for (int m = 0; m < NH; m++) begin
      apb_read(TT_COUNT0 + 12'(4 * m), data, err);
      passes[m] = data[15:0];
      text = {text, $sformatf(" %0d", passes[m])};
      $display("macro %0d: %0d transparent passes, %0d words skipped, %0d fails", m, passes[m],
               data[23:16], data[31:24]);
    end
    low   = passes[0];
    high  = passes[0];
    steps = 0;
    for (int m = 0; m < NH; m++) begin
      if (passes[m] < low) low = passes[m];
      if (passes[m] > high) high = passes[m];
      if (passes[m] != passes[(m+1)%NH]) steps++;
    end
    if (high - low > 1 || steps > 2) fail($sformatf("pass counts%s are not a sweep", text));
    if (low < rounds) fail($sformatf("pass counts%s below %0d rounds", text, rounds));
  endtask

  task automatic scan_dr(int len, logic [255:0] din, output logic [255:0] dout);
    u_tap.scan_dr(len, din, dout);
  endtask

  task automatic check_waves();
    int unsigned wave[NM];
    bit repaired[NM];
    for (int m = 0; m < NM; m++) begin
      if ($fscanf(fd, "%h", wave[m]) != 1) fail("waves: stimulus ends early");
      repaired[m] = wave[m][8];
      wave[m] = wave[m] & 8'hff;
      $display("macro %0d wave %0d: cycles %0d to %0d", m, wave[m],
               first_access[m] - longint'(release_cycle), last_access[m] - longint'(release_cycle));
      if (first_access[m] < 0) fail($sformatf("macro %0d was not tested before mem_ready_o", m));
    end
    for (int a = 0; a < NM; a++) begin
      for (int b = 0; b < NM; b++) begin
        if (wave[a] < wave[b] && !repaired[a] && last_access[a] >= first_access[b]) begin
          fail($sformatf(
               "macro %0d (wave %0d) still active when macro %0d (wave %0d) starts",
               a,
               wave[a],
               b,
               wave[b]
               ));
        end
        if (wave[a] == wave[b] && a < b && !repaired[a] && !repaired[b] &&
            (last_access[a] < first_access[b]
            || last_access[b] < first_access[a])) begin
          fail($sformatf("macros %0d and %0d of wave %0d do not overlap", a, b, wave[a]));
        end
      end
    end
  endtask

  // from Shift-DR to Exit1-DR
  task automatic shift_bits(int len, logic [255:0] din);
    logic out;
    for (int i = 0; i < len; i++) u_tap.clock(i == len - 1, din[i], out);
  endtask

  // status scans until RUN_DONE, never with RUN_FAIL clear
  task automatic watch_status(int len, logic [255:0] din, int done_pos, int fail_pos, int limit);
    logic [255:0] dout;
    for (int i = 0; i < limit; i++) begin
      scan_dr(len, din, dout);
      if (dout[done_pos] && !dout[fail_pos]) begin
        fail($sformatf("status capture %0d shows RUN_DONE with RUN_FAIL clear", i));
        return;
      end
      if (dout[done_pos]) return;
    end
    fail($sformatf("RUN_DONE not seen in %0d status scans", limit));
  endtask

  // TRST pulse at a given delay after the TCK edge into Update-DR
  task automatic trst_after_update(int len, logic [255:0] din, int delay_ps, int width_ps);
    logic out;
    u_tap.clock(1'b1, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    shift_bits(len, din);
    u_tap.clock(1'b1, 1'b0, out);
    u_tap.pulse_trst(delay_ps, width_ps);
    u_tap.idle((delay_ps + width_ps) / (2 * u_tap.half_period_ps) + 3);
    u_tap.reset_tms();
  endtask

  // APB and TAP starts in the first cycle after the rst_ni release
  task automatic start_at_release(int unsigned cycles, int len, logic [255:0] din,
                                  logic [11:0] addr, logic [31:0] data);
    logic out;
    bit   err;
    @(negedge clk);
    rst_n = 1'b0;
    for (int m = 0; m < NM; m++) begin
      if (traffic_on[m]) dispatch(OP_TRAFFIC_STOP, m);
      dispatch(OP_FORGET, m);
      first_access[m] = -1;
      last_access[m]  = -1;
    end
    repeat (cycles) @(posedge clk);

    // scan to Pause-DR, then Exit2-DR, so that the next TCK edge is Update-DR
    u_tap.clock(1'b1, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    shift_bits(len, din);
    u_tap.clock(1'b0, 1'b0, out);
    u_tap.clock(1'b1, 1'b0, out);

    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    fork
      begin
        u_apb.write(addr, data, err);
        if (err !== 1'b1) fail("START in the first cycle after reset release was not refused");
      end
      u_tap.clock(1'b1, 1'b0, out);
    join
    u_tap.clock(1'b0, 1'b0, out);
    @(posedge clk);
  endtask

  // Status and access scans across an rst_ni pulse (kind 0), a trst_ni pulse (1)
  // or the power-on release of rst_ni (2). Each scan sets its GO bit only after
  // BUSY, TARGET_READY and ACC_ERR have come out, so that its own Update-DR acts
  // on what it captured: no GO (mode 0), GO from the first link wait (1), from the
  // first capture with BUSY clear (2), or from every capture until a launch is
  // taken (3). Each GO is judged by ACC_ERR at the next capture.
  task automatic link_scan(int unsigned kind, int unsigned hold, int unsigned pre, int len,
                           logic [255:0] din, int go_pos, int status_pos, int unsigned mode,
                           bit expected_err, logic [11:0] addr, logic [31:0] init,
                           int unsigned limit);
    logic [255:0] dout;
    logic [255:0] scan_din;
    logic [3:0] captured;
    logic [31:0] data;
    logic [31:0] last;
    logic busy, ready, acc_err;
    bit go, err;
    bit after = kind == 2;
    bit risen = 1'b0, link_back = 1'b0, pending = 1'b0, taken = 1'b0;
    int unsigned low = 0, waits = 0, settled = 0, rise_scan = 0, back_scan = 0;
    int unsigned launches = 0, refusals = 0, refused_ready = 0, scans = 0;
    string where;
    last = init;
    if (kind == 2 && rst_n !== 1'b0) begin
      fail("power-on scans after rst_ni was released");
      return;
    end

    for (int s = 0; s < int'(limit) && settled < 2; s++) begin
      if (s == int'(pre)) begin
        case (kind)
          0: begin
            fork
              reset_pulse(hold);
            join_none
            #1;
          end
          1: begin
            u_tap.reset_trst();
            u_tap.scan_ir(4'b0100, captured);
            if (captured !== 4'b0101) fail($sformatf("Capture-IR gave %b after TRST", captured));
            u_tap.scan_dr(3, 256'b011, dout);
            if (dout[2:0] !== 3'b000) fail($sformatf("SIBs %b after TRST, not closed", dout[2:0]));
          end
          default: begin
            fork
              begin
                repeat (hold) @(posedge clk);
                rst_n <= 1'b1;
                release_cycle = cycle + 1;
              end
            join_none
            #1;
          end
        endcase
        after = 1'b1;
      end

      scans++;
      where = $sformatf("capture %0d", s);
      go = 1'b0;
      scan_din = din;
      if (mode == 3) scan_din[go_pos+12+:32] = din[go_pos+12+:32] + 32'(s);
      u_tap.enter_dr();
      for (int i = 0; i < len; i++) begin
        if (i == status_pos + 3) begin
          busy = dout[status_pos];
          ready = dout[status_pos+1];
          acc_err = dout[status_pos+2];
          if ($isunknown({busy, ready, acc_err})) begin
            fail($sformatf("%s: BUSY %b, TARGET_READY %b, ACC_ERR %b", where, busy, ready,
                           acc_err));
            busy = 1'b0;
            ready = 1'b0;
            acc_err = 1'b0;
          end
          if (busy && !ready) fail($sformatf("%s: BUSY set with TARGET_READY clear", where));
          if (!after && (!ready || busy)) begin
            fail($sformatf("%s: BUSY %b, TARGET_READY %b before the reset", where, busy, ready));
          end

          // outcome of the GO of the scan before
          if (pending) begin
            if (acc_err) begin
              refusals++;
              if (ready) refused_ready++;
            end else begin
              taken = 1'b1;
              last = data;
            end
          end

          // link return, seen from captures with no access in flight
          if (after && !ready) begin
            if (risen) fail($sformatf("%s: TARGET_READY fell again", where));
            low++;
          end else if (after && (risen || low > 0 || kind == 1)) begin
            if (!risen) rise_scan = s;
            risen = 1'b1;
            if (busy && !(pending && !acc_err)) begin
              if (link_back) fail($sformatf("%s: BUSY set with no access in flight", where));
              else waits++;
            end
            if (!busy && !link_back) back_scan = s;
            if (!busy) link_back = 1'b1;
          end

          case (mode)
            1: go = launches == 0 && risen && busy && !link_back;
            2: go = launches == 0 && link_back;
            3: go = after && !taken && (low > 0 || kind == 1);
            default: go = 1'b0;
          endcase
        end
        u_tap.clock(i == len - 1, i == go_pos ? go : scan_din[i], dout[i]);
      end
      u_tap.leave();

      if ({dout[status_pos+2], dout[status_pos]} !== dout[go_pos+:2]) begin
        fail($sformatf("%s: access segment BUSY %b ACC_ERR %b, status segment %b %b", where,
                       dout[go_pos], dout[go_pos+1], dout[status_pos], dout[status_pos+2]));
      end
      if (pending && !acc_err && dout[go_pos+2+:10] !== addr[11:2]) begin
        fail($sformatf("%s: last launched address %h after a launch, expected %h", where,
                       dout[go_pos+2+:10], addr[11:2]));
      end
      if (pending && mode == 2 && acc_err !== expected_err) begin
        fail($sformatf("%s: ACC_ERR %b after the launch from a capture with BUSY clear", where,
                       acc_err));
      end
      if (risen && link_back && !busy && !pending && !go) settled++;
      pending = go;
      if (go) begin
        launches++;
        data = scan_din[go_pos+12+:32];
      end
    end

    $display("link scans %0d, TARGET_READY low %0d, back %0d, BUSY clear %0d, waits %0d", scans,
             low, rise_scan, back_scan, waits);
    $display("link GO %0d, refused %0d, refused with TARGET_READY next %0d", launches, refusals,
             refused_ready);
    link_waits += waits;
    link_refused_ready += refused_ready;
    if (mode == 1) link_launches += launches;
    if (!risen) fail($sformatf("TARGET_READY not back within %0d scans", limit));
    else if (kind != 1 && low == 0) fail("no capture with TARGET_READY low");
    if (mode >= 2 && launches == 0) fail("no GO shifted in");
    if (mode == 2 && !taken) fail("the GO from a capture with BUSY clear was refused");
    if (settled < 2) fail($sformatf("BUSY not settled within %0d scans", limit));
    while (rst_n !== 1'b1) @(posedge clk);

    // the register holds the data of the last launch
    repeat (2) @(posedge clk);
    apb_read(addr, data, err);
    if (err || data !== last) begin
      fail($sformatf("read of %h after the link scans: %h, pslverr %0d, expected %h", addr, data,
                     err, last));
    end
  endtask

  // link waits, launches from them and refusals seen since the last count
  task automatic link_count(int unsigned min_waits, int unsigned min_launches,
                            int unsigned min_refused);
    $display("link count: waits %0d, GO from them %0d, refused with TARGET_READY next %0d",
             link_waits, link_launches, link_refused_ready);
    if (link_launches < min_launches) begin
      fail($sformatf("%0d GO from a capture with TARGET_READY back and BUSY set, expected %0d",
                     link_launches, min_launches));
    end
    if (link_waits < min_waits) begin
      fail($sformatf("%0d captures with TARGET_READY back and BUSY set, expected at least %0d",
                     link_waits, min_waits));
    end
    if (link_refused_ready < min_refused) begin
      fail($sformatf("%0d GO refused with TARGET_READY set at the next capture, expected %0d",
                     link_refused_ready, min_refused));
    end
    link_waits = 0;
    link_launches = 0;
    link_refused_ready = 0;
  endtask

  // requests seen by the job scheduler since its log was cleared
  task automatic qsc_wait(int unsigned count, longint limit);
    longint start;
    start = cycle;
    while (u_jobs.requests() < count && cycle - start <= limit) @(posedge clk);
    if (u_jobs.requests() < count) begin
      fail($sformatf("%0d quiesce requests within %0d cycles, expected %0d", u_jobs.requests(),
                     limit, count));
    end
  endtask

  task automatic qsc_free(longint limit);
    longint start;
    start = cycle;
    while ((qsc_req !== 1'b0 || qsc_ack !== 1'b0) && cycle - start <= limit) @(posedge clk);
    if (qsc_req !== 1'b0 || qsc_ack !== 1'b0) begin
      fail($sformatf("quiesce handshake not free within %0d cycles", limit));
    end
  endtask

  // the first requests since the log was cleared, each {tables, streams}
  task automatic qsc_log();
    logic [NSTREAM:0] seen;
    if (!read_args(1)) return;
    for (int n = 0, total = int'(arg[0]); n < total; n++) begin
      if ($fscanf(fd, "%h", arg[1]) != 1) begin
        fail("qsclog: stimulus ends early");
        return;
      end
      seen = u_jobs.request_at(n);
      if (n >= int'(u_jobs.requests())) begin
        fail($sformatf("quiesce request %0d not seen, expected %h", n, arg[1][NSTREAM:0]));
      end else if (seen !== arg[1][NSTREAM:0]) begin
        fail($sformatf("quiesce request %0d is %h, expected %h", n, seen, arg[1][NSTREAM:0]));
      end
    end
  endtask

  // Waits for the request to be up and then to fall, and writes offset cycles
  // after the edge at which it was first seen low.
  task automatic timed_write(int unsigned offset, logic [11:0] addr, logic [31:0] data,
                             bit expected_err);
    timed_write_busy = 1'b1;
    fork
      begin
        while (qsc_req !== 1'b1) @(posedge clk);
        while (qsc_req !== 1'b0) @(posedge clk);
        repeat (offset) @(posedge clk);
        apb_write(addr, data, 4'hf, expected_err);
        $display("%0t ps: write of %h %0d cycles after the request fell", $time, addr, offset);
        timed_write_busy = 1'b0;
      end
    join_none
    #1;
  endtask

  // An APB transfer whose first access cycle is offset cycles from the first
  // cycle of a port event. A transfer at or before the event is placed where the
  // event fell after the previous release, so the stimulus up to it must be the
  // same, and the event is checked to fall there again. expected_err 2 leaves
  // the answer open, and a read may give either of two values.
  task automatic transfer_at(int unsigned e, int offset, bit write, logic [11:0] addr,
                             logic [31:0] data, int unsigned answer, logic [1:0] expected_err,
                             logic [31:0] first, logic [31:0] second, logic [31:0] care);
    longint base;
    longint access;
    bit predicted;
    bit err;
    logic [31:0] rdata;
    string what;
    string step;
    step = $sformatf("%0d", offset);
    if (offset >= 0) step = {"+", step};
    what = $sformatf("of %h at %s %s", addr, event_name(e), step);
    what = write ? {"write ", what} : {"read ", what};
    #1;
    forever begin
      event_sample(e);
      if (event_now[e] >= 0) base = event_now[e];
      else if (offset < 1) base = event_before[e];
      else base = -1;
      if (base >= 0 && longint'(cycle) >= release_cycle + base + offset - 1) break;
      if (longint'(cycle) - release_cycle > EVENT_WAIT) begin
        fail($sformatf("%s: no event, or none after the release before, within %0d cycles",
                       what, EVENT_WAIT));
        return;
      end
      @(posedge clk);
      #1;
    end
    predicted = event_now[e] < 0;
    access = release_cycle + base + offset;
    if (longint'(cycle) != access - 1) begin
      fail($sformatf("%s: setup phase due in cycle %0d, stimulus reached cycle %0d", what,
                     access - 1, cycle));
      return;
    end

    u_apb.transfer(write, addr, data, 4'hf, rdata, err);
    answer_err[answer] = err;
    answer_data[answer] = write ? '0 : rdata;
    if (write) $display("%0t ps: %s, pslverr %0d", $time, what, err);
    else $display("%0t ps: %s, pslverr %0d, data %h", $time, what, err, rdata);
    if (expected_err != 2'd2 && err !== expected_err[0]) begin
      fail($sformatf("%s: pslverr %0d, expected %0d", what, err, expected_err[0]));
    end
    if (!write && ((rdata ^ first) & care) != 0 && ((rdata ^ second) & care) != 0) begin
      fail($sformatf("%s: %h, expected %h or %h under %h", what, rdata, first, second, care));
    end

    if (predicted) begin
      while (event_now[e] < 0 && longint'(cycle) <= release_cycle + event_before[e] + 1) begin
        @(posedge clk);
      end
      if (event_now[e] != event_before[e]) begin
        fail($sformatf("%s: event %0d cycles after the release, %0d after the one before",
                       what, event_now[e], event_before[e]));
      end
    end
  endtask

  // Skips the given number of stimulus lines unless a timed transfer got the
  // answer named.
  task automatic answer_when();
    string line;
    if (!read_args(3)) return;
    if (!answer_err.exists(int'(arg[0]))) begin
      fail($sformatf("no answer %0d to branch on", arg[0]));
      return;
    end
    if (answer_err[int'(arg[0])] !== arg[1][0]) begin
      // the rest of this line, then the lines of the other answer
      for (int n = 0; n <= int'(arg[2]); n++) void'($fgets(line, fd));
    end
  endtask

  // START writes against STATUS reads at the same offsets, one pair an offset in
  // order: a START is refused exactly when its read shows a bit of the mask, and
  // the reads switch once, from showing one to showing none.
  task automatic answers_agree();
    logic [31:0] mask;
    int offset[$];
    int read_answer[$];
    int write_answer[$];
    int unsigned switches;
    bit refusing;
    string outcome;
    if (!read_args(2)) return;
    mask = arg[0][31:0];
    for (int n = 0, total = int'(arg[1]); n < total; n++) begin
      if ($fscanf(fd, "%h %h %h", arg[2], arg[3], arg[4]) != 3) begin
        fail("agree: stimulus ends early");
        return;
      end
      if (!answer_err.exists(int'(arg[3])) || !answer_err.exists(int'(arg[4]))) begin
        fail($sformatf("agree: answers %0d and %0d not both taken", arg[3], arg[4]));
        return;
      end
      offset.push_back(int'(arg[2][31:0]));
      read_answer.push_back(int'(arg[3]));
      write_answer.push_back(int'(arg[4]));
    end
    switches = 0;
    foreach (offset[n]) begin
      refusing = (answer_data[read_answer[n]] & mask) != 0;
      if (answer_err[write_answer[n]]) outcome = "refused";
      else outcome = "accepted";
      $display("offset %0d: STATUS %h, START %s", offset[n], answer_data[read_answer[n]],
               outcome);
      if (answer_err[write_answer[n]] != refusing) begin
        fail($sformatf("offset %0d: START %s, but STATUS reads %h", offset[n], outcome,
                       answer_data[read_answer[n]]));
      end
      if (n > 0 && refusing != ((answer_data[read_answer[n-1]] & mask) != 0)) switches++;
    end
    if (offset.size() == 0 || (answer_data[read_answer[0]] & mask) == 0 || switches != 1) begin
      fail($sformatf("STATUS reads do not switch once from refusing to free over offsets %0d to %0d",
                     offset.size() ? offset[0] : 0, offset.size() ? offset[$] : 0));
    end
  endtask

  // A TAP write and an APB write placed against each other. The DR scan stops in
  // Exit1-DR, the rising TCK edge into Update-DR is moved to phase_ps after a
  // rising clk_i edge, and the first access cycle of the APB write falls offset
  // cycles from the cycle that this clk_i edge opens. After RACE_IDLE TCK cycles in
  // Run-Test/Idle the access segment is scanned until BUSY reads zero, and both
  // answers are kept.
  task automatic race(int len, logic [255:0] din, logic [255:0] poll_din, int busy_pos,
                      int err_pos, int unsigned phase_ps, int offset, logic [11:0] tap_addr,
                      logic [11:0] apb_addr, logic [31:0] apb_data, int unsigned apb_answer,
                      int unsigned tap_answer);
    logic out;
    logic [255:0] dout;
    logic [31:0] rdata;
    longint rise_at;
    longint target;
    longint anchor;
    longint first;
    int unsigned tries;
    bit err;
    string step;
    step = $sformatf("%0d", offset);
    if (offset >= 0) step = {"+", step};

    // Capture-DR, Shift-DR, Exit1-DR
    u_tap.clock(1'b1, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    u_tap.clock(1'b0, 1'b0, out);
    shift_bits(len, din);

    fork
      begin
        u_tap.clock(1'b1, 1'b0, out);
        u_tap.idle(RACE_IDLE);
      end
      begin
        @(negedge tck);
        rise_at = longint'($time) + longint'(u_tap.half_period_ps);
        @(posedge clk);
        #1;
        first = cycle;
        target = longint'($time) - 1 + longint'(phase_ps);
        anchor = first;
        while (target <= rise_at || anchor + offset - 1 < first) begin
          target += 2 * CLK_HALF_PS;
          anchor++;
        end
        u_tap.delay_rise(int'(target - rise_at));
        while (cycle < anchor + offset - 1) begin
          @(posedge clk);
          #1;
        end
        u_apb.transfer(1'b1, apb_addr, apb_data, 4'hf, rdata, err);
      end
    join

    tries = 0;
    do begin
      scan_dr(len, poll_din, dout);
      tries++;
    end while (dout[busy_pos] !== 1'b0 && tries < 64);
    if (dout[busy_pos] !== 1'b0) fail($sformatf("BUSY still set after %0d scans", tries));

    answer_err[apb_answer] = err;
    answer_err[tap_answer] = dout[err_pos];
    answer_what[apb_answer] = $sformatf("APB write of %h at %s", apb_addr, step);
    answer_what[tap_answer] = $sformatf("TAP write of %h at %s", tap_addr, step);
    answer_tap[apb_answer] = 1'b0;
    answer_tap[tap_answer] = 1'b1;
    $display("%0t ps: APB write of %h at %s, pslverr %0d; TAP write of %h, ACC_ERR %0d", $time,
             apb_addr, step, err, tap_addr, dout[err_pos]);
  endtask

  task automatic answer_check(int unsigned answer, bit expected);
    if (!answer_err.exists(answer)) begin
      fail($sformatf("no answer %0d to check", answer));
    end else if (answer_err[answer] !== expected) begin
      fail($sformatf("%s: %s %0d, expected %0d", answer_what[answer],
                     answer_tap[answer] ? "ACC_ERR" : "pslverr", answer_err[answer], expected));
    end
  endtask

  task automatic answer_read(logic [11:0] addr, int unsigned answer);
    logic [31:0] data;
    bit err;
    apb_read(addr, data, err);
    answer_err[answer] = err;
    answer_data[answer] = data;
    if (err) fail($sformatf("read of %h answered with pslverr", addr));
  endtask

  // For each offset in order, a pair of writes to one register read back (the
  // TAP's value read back when the APB write went first) against the answer of a
  // placed pair with a START. Both must tell the same order, and the order must
  // switch once over the offsets, from the APB first to the TAP first.
  task automatic race_agree();
    int offset[$];
    bit apb_first[$];
    int unsigned switches;
    bit by_value;
    bit by_answer;
    if (!read_args(1)) return;
    for (int n = 0, total = int'(arg[0]); n < total; n++) begin
      if (!read_args(5)) return;
      if (!answer_err.exists(int'(arg[1])) || !answer_err.exists(int'(arg[3]))) begin
        fail($sformatf("race agree: answers %0d and %0d not both taken", arg[1], arg[3]));
        return;
      end
      by_value = answer_data[int'(arg[1])] == arg[2][31:0];
      by_answer = answer_err[int'(arg[3])] == arg[4][0];
      $display("offset %0d: %s first by the read back %h, %s first by the %s",
               int'(arg[0][31:0]), by_value ? "APB" : "TAP", answer_data[int'(arg[1])],
               by_answer ? "APB" : "TAP", answer_what[int'(arg[3])]);
      if (by_value != by_answer) begin
        fail($sformatf("%s: %s %0d, but the two writes at that place went %s first",
                       answer_what[int'(arg[3])],
                       answer_tap[int'(arg[3])] ? "ACC_ERR" : "pslverr",
                       answer_err[int'(arg[3])], by_value ? "APB" : "TAP"));
      end
      offset.push_back(int'(arg[0][31:0]));
      apb_first.push_back(by_value);
    end
    switches = 0;
    foreach (apb_first[n]) if (n > 0 && apb_first[n] != apb_first[n-1]) switches++;
    if (offset.size() == 0 || !apb_first[0] || apb_first[$] || switches != 1) begin
      fail($sformatf("the order does not switch once from APB first to TAP first over %0d to %0d",
                     offset.size() ? offset[0] : 0, offset.size() ? offset[$] : 0));
    end
  endtask

  // the first requests against two expected orders, each {tables, streams}
  task automatic qsc_either();
    logic [NSTREAM:0] first[$];
    logic [NSTREAM:0] second[$];
    bit first_ok;
    bit second_ok;
    if (!read_args(1)) return;
    for (int n = 0, total = 2 * int'(arg[0]); n < total; n++) begin
      if ($fscanf(fd, "%h", arg[1]) != 1) begin
        fail("qsceither: stimulus ends early");
        return;
      end
      if (n < total / 2) first.push_back(arg[1][NSTREAM:0]);
      else second.push_back(arg[1][NSTREAM:0]);
    end
    first_ok  = u_jobs.requests() >= first.size();
    second_ok = first_ok;
    foreach (first[n]) begin
      if (u_jobs.request_at(n) !== first[n]) first_ok = 1'b0;
      if (u_jobs.request_at(n) !== second[n]) second_ok = 1'b0;
    end
    if (first_ok) order_seen.push_back(0);
    else if (second_ok) order_seen.push_back(1);
    else fail($sformatf("the first %0d quiesce requests in neither expected order", first.size()));
  endtask

  // the orders seen so far switch once, from the first to the second
  task automatic qsc_switch();
    string text;
    int unsigned switches;
    text = "";
    switches = 0;
    foreach (order_seen[n]) begin
      text = {text, $sformatf(" %0d", order_seen[n])};
      if (n > 0 && order_seen[n] != order_seen[n-1]) switches++;
    end
    $display("request orders seen:%s", text);
    if (order_seen.size() == 0 || order_seen[0] != 0 || switches != 1) begin
      fail($sformatf("request orders%s do not switch once from the first to the second", text));
    end
    order_seen.delete();
  endtask

  // Macros under transparent test in turn, from the first expected one on. A
  // macro counts once TT_STATUS shows it at two words from min_word on, so a word
  // begun before a move to a target, or a status read while the tester changes
  // macro, is not taken for a pass.
  task automatic tt_order(int unsigned min_word, longint limit, int unsigned count);
    logic [31:0] data;
    int unsigned expected[$];
    int unsigned seen[$];
    int unsigned last_word[$];
    int candidate;
    int candidate_word;
    longint start;
    string text;
    bit err;
    for (int unsigned n = 0; n < count; n++) begin
      if ($fscanf(fd, "%h", arg[0]) != 1) begin
        fail("ttorder: stimulus ends early");
        return;
      end
      expected.push_back(int'(arg[0]));
    end
    start = cycle;
    candidate = -1;
    candidate_word = -1;
    while (seen.size() < count && cycle - start <= limit) begin
      apb_read(TT_STATUS, data, err);
      if (!err && data[0] && data[26:16] >= 11'(min_word)) begin
        if (int'(data[8:4]) != candidate) begin
          candidate = int'(data[8:4]);
          candidate_word = int'(data[26:16]);
        end else if (int'(data[26:16]) != candidate_word &&
                     ((seen.size() == 0 && candidate == int'(expected[0])) ||
                      (seen.size() > 0 && candidate != int'(seen[$])))) begin
          seen.push_back(candidate);
          last_word.push_back(0);
        end
      end
      if (!err && data[0] && seen.size() > 0 && int'(data[8:4]) == seen[$]) begin
        last_word[$] = int'(data[26:16]);
      end
      @(posedge clk);
    end
    text = "";
    foreach (seen[n]) text = {text, $sformatf(" %0d (to word %0d)", seen[n], last_word[n])};
    $display("%0t ps: macros under transparent test:%s", $time, text);
    foreach (expected[n]) begin
      if (n >= seen.size()) begin
        fail($sformatf(
             "transparent test of macro %0d (place %0d) not seen within %0d cycles",
             expected[n],
             n,
             limit
             ));
        return;
      end
      if (seen[n] != expected[n]) begin
        fail($sformatf(
             "macro %0d under transparent test in place %0d, expected %0d", seen[n], n, expected[n]
             ));
        return;
      end
    end
    $display("%0t ps: transparent test order as expected after %0d cycles", $time, cycle - start);
  endtask

  // A macro newly shown under transparent test starts its pass at TT_LO, so a
  // read taken a few cycles after the move shows at most the word after it.
  task automatic tt_moves(longint limit, int unsigned lo);
    logic [31:0] data;
    logic [31:0] last;
    int unsigned moves;
    longint start;
    bit err;
    last  = '0;
    moves = 0;
    start = cycle;
    while (cycle - start <= limit) begin
      apb_read(TT_STATUS, data, err);
      if (!err && data[0] && last[0] && data[8:4] != last[8:4]) begin
        moves++;
        if (data[26:16] > 11'(lo + 1)) begin
          fail($sformatf(
               "TT_STATUS %h after %h: macro %0d shown at word %0d, its pass starts at %0d",
               data,
               last,
               data[8:4],
               data[26:16],
               lo
               ));
        end
      end
      if (!err) last = data;
      @(posedge clk);
    end
    $display("%0t ps: %0d moves of the transparent tester seen", $time, moves);
  endtask

  task automatic run_commands();
    string command;
    string text;
    logic [31:0] data;
    logic [255:0] dout;
    logic [3:0] captured;
    bit err;
    forever begin
      if ($fscanf(fd, "%s", command) != 1) begin
        fail("stimulus has no end command");
        return;
      end
      command_count++;
      case (command)
        "end": return;
        "note": begin
          void'($fscanf(fd, "%s", text));
          $display("%0t ps: %s", $time, text);
        end
        "straps":
        if (read_args(2)) begin
          post_en = arg[0][0];
          post_budget = arg[1][3:0];
        end
        "fuselat": if (read_args(2)) u_fuse.set_latency(int'(arg[0]), int'(arg[1]));
        "fuse":
        if (read_args(3)) begin
          u_fuse.set_word(int'(arg[0]), arg[1][31:0]);
          u_fuse.set_error(int'(arg[0]), arg[2][0]);
        end
        "sa": if (read_args(4)) dispatch(OP_STUCK, int'(arg[0]));
        "tf": if (read_args(4)) dispatch(OP_TRANSITION, int'(arg[0]));
        "cf": if (read_args(7)) dispatch(OP_COUPLING, int'(arg[0]));
        "af": if (read_args(3)) dispatch(OP_ALIAS, int'(arg[0]));
        "clrf": if (read_args(1)) dispatch(OP_CLEAR, int'(arg[0]));
        "poke": if (read_args(3)) dispatch(OP_POKE, int'(arg[0]));
        "spf": if (read_args(4)) dispatch(arg[3][0] ? OP_FORCE1 : OP_FORCE0, int'(arg[0]));
        "spr": if (read_args(3)) dispatch(OP_RELEASE, int'(arg[0]));
        "rst": if (read_args(1)) reset_pulse(int'(arg[0]));
        "ready": if (read_args(2)) wait_ready(longint'(arg[0]), arg[1][0]);
        "idle": if (read_args(1)) repeat (int'(arg[0])) @(posedge clk);
        "wr": if (read_args(3)) apb_write(arg[0][11:0], arg[1][31:0], 4'hf, arg[2][0]);
        "wrs": if (read_args(4)) apb_write(arg[0][11:0], arg[1][31:0], arg[2][3:0], arg[3][0]);
        "rd":
        if (read_args(4)) begin
          apb_read(arg[0][11:0], data, err);
          check_value(256'(data), arg[1], arg[2], $sformatf("read of %h", arg[0][11:0]));
          if (err !== arg[3][0]) begin
            fail($sformatf("read of %h: pslverr %0d, expected %0d", arg[0][11:0], err, arg[3][0]));
          end
        end
        "rdr":
        if (read_args(3)) begin
          apb_read(arg[0][11:0], data, err);
          if (err || data < arg[1][31:0] || data > arg[2][31:0]) begin
            fail($sformatf("read of %h: %0d outside %0d to %0d", arg[0][11:0], data, arg[1], arg[2]
                 ));
          end
        end
        "rd2":
        if (read_args(3)) begin
          apb_read(arg[0][11:0], data, err);
          if (err || (data != arg[1][31:0] && data != arg[2][31:0])) begin
            fail($sformatf(
                 "read of %h: %h is neither %h nor %h",
                 arg[0][11:0],
                 data,
                 arg[1][31:0],
                 arg[2][31:0]
                 ));
          end
        end
        "poll": if (read_args(4)) poll(arg[0][11:0], arg[1][31:0], arg[2][31:0], longint'(arg[3]));
        "irqwait": if (read_args(1)) wait_irq(longint'(arg[0]));
        "ewr": if (read_args(3)) engine_write(int'(arg[0]), arg[1][11:0], arg[2][127:0]);
        "erd": if (read_args(3)) engine_read(int'(arg[0]), arg[1][11:0], arg[2][127:0]);
        "traffic":
        if (read_args(7)) begin
          dispatch(arg[1][0] ? OP_TRAFFIC_START : OP_TRAFFIC_STOP, int'(arg[0]));
        end
        "trchk": begin
          for (int m = 0; m < NM; m++) begin
            if (traffic_errors[m] != 0) begin
              fail($sformatf(
                   "engine traffic on macro %0d: %0d read mismatches", m, traffic_errors[m]));
            end
            if (traffic_checked[m] != 0) begin
              $display("engine traffic on macro %0d: %0d reads checked", m, traffic_checked[m]);
            end
          end
        end
        "tck":
        if (read_args(2)) begin
          u_tap.set_half_period(int'(arg[0]));
          #(int'(arg[1]));
        end
        "trst": u_tap.reset_trst();
        "tapreset": u_tap.reset_tms();
        "tckidle": if (read_args(1)) u_tap.idle(int'(arg[0]));
        "tckalign": if (read_args(1)) tck_align(int'(arg[0]));
        "tapgap": if (read_args(1)) tap_gap(int'(arg[0]));
        "ir":
        if (read_args(2)) begin
          u_tap.scan_ir(arg[0][3:0], captured);
          if (captured !== arg[1][3:0]) begin
            fail($sformatf("Capture-IR gave %b, expected %b", captured, arg[1][3:0]));
          end
        end
        "dr":
        if (read_args(4)) begin
          scan_dr(int'(arg[0]), arg[1], dout);
          check_value(dout, arg[2], arg[3], $sformatf("DR scan of %0d bits", arg[0]));
        end
        "drpoll":
        if (read_args(6)) begin
          int unsigned tries;
          tries = 0;
          do begin
            scan_dr(int'(arg[0]), arg[1], dout);
            tries++;
          end while (dout[arg[2][7:0]] !== 1'b0 && tries < int'(arg[3]));
          if (dout[arg[2][7:0]] !== 1'b0) begin
            fail($sformatf("chain bit %0d still set after %0d scans", arg[2], tries));
          end
          check_value(dout, arg[4], arg[5], $sformatf("DR scan of %0d bits", arg[0]));
        end
        "drwatch":
        if (read_args(5))
          watch_status(int'(arg[0]), arg[1], int'(arg[2]), int'(arg[3]), int'(arg[4]));
        "trstwr":
        if (read_args(4)) trst_after_update(int'(arg[0]), arg[1], int'(arg[2]), int'(arg[3]));
        "rstgo":
        if (read_args(5)) begin
          start_at_release(int'(arg[0]), int'(arg[1]), arg[2], arg[3][11:0], arg[4][31:0]);
        end
        "linkscan":
        if (read_args(12)) begin
          link_scan(int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]), arg[4], int'(arg[5]),
                    int'(arg[6]), int'(arg[7]), arg[8][0], arg[9][11:0], arg[10][31:0],
                    int'(arg[11]));
        end
        "linkcount": if (read_args(3)) link_count(int'(arg[0]), int'(arg[1]), int'(arg[2]));
        "waves": check_waves();
        "trpat": if (read_args(2)) dispatch(OP_PATTERN, int'(arg[0]));
        "efill":
        if (read_args(4)) begin
          engine_scan(OP_FILL, int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]));
        end
        "escan":
        if (read_args(3)) engine_scan(OP_SCAN, int'(arg[0]), int'(arg[1]), int'(arg[2]), 0);
        "portchk": if (read_args(1)) port_check = NH'(arg[0]);
        "ttwatch":
        if (read_args(2)) begin
          if (arg[1][0]) begin
            watch_on[int'(arg[0])] = 1'b1;
            watch_solid[int'(arg[0])] = 1'b0;
          end else begin
            if (watch_on[int'(arg[0])] && !watch_solid[int'(arg[0])]) begin
              fail($sformatf("macro %0d: no March write seen", arg[0]));
            end
            watch_on[int'(arg[0])] = 1'b0;
          end
        end
        "ttgo": if (read_args(2)) tt_pass_time(arg[0][31:0], longint'(arg[1]));
        "ttrot": if (read_args(1)) tt_rotation(int'(arg[0]));
        "rdf":
        if (read_args(5)) begin
          read_field(arg[0][11:0], int'(arg[1]), int'(arg[2]), arg[3][31:0], arg[4][31:0]);
        end
        "pollall": if (read_args(2)) poll_all(longint'(arg[0]), int'(arg[1]));
        "trdrop": if (read_args(2)) dispatch(OP_DROPPED, int'(arg[0]));
        "fence": check_fence();
        "rzero": raise_zero();
        "fclr": raise_clears();
        "rchk":
        if (read_args(4)) begin
          raise_check(int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]));
        end
        "trsplit": if (read_args(9)) dispatch(OP_SPLIT, int'(arg[0]));
        "shadow": if (read_args(3)) dispatch(OP_SHADOW, int'(arg[0]));
        "fwin":
        if (read_args(7)) begin
          fence_in_window(int'(arg[0]), arg[1][31:0], arg[2][HAW-1:0], int'(arg[3]), arg[4][11:0],
                          arg[5][31:0], longint'(arg[6]));
        end
        "fwend": if (read_args(1)) fence_window_end(arg[0][0]);
        "fwcov": if (read_args(2)) fence_window_cover(int'(arg[0]), int'(arg[1]));
        "eseq": if (read_args(2)) engine_sequence(int'(arg[0]), int'(arg[1]));
        "apbbg":
        if (read_args(4)) begin
          if (arg[0][0]) background_start(arg[1][11:0], arg[2][31:0], arg[3][31:0]);
          else background_stop();
        end
        "rstacc":
        if (read_args(12)) begin
          reset_accesses(int'(arg[0]), int'(arg[1]), int'(arg[2]), arg[3], int'(arg[4]), arg[5],
                         arg[6][0], arg[7][11:0], arg[8][31:0], arg[9][0], arg[10][31:0],
                         arg[11][31:0]);
        end
        "snapscan":
        if (read_args(5)) begin
          if (arg[0][0]) snap_scan_start(int'(arg[1]), arg[2], int'(arg[3]), longint'(arg[4]));
          else snap_scan_stop();
        end
        "snapwait": if (read_args(2)) snap_wait(int'(arg[0]), longint'(arg[1]));
        "rsttt":
        if (read_args(5)) begin
          reset_tt_window(int'(arg[0]), arg[1][31:0], int'(arg[2]), int'(arg[3]), int'(arg[4]),
                          longint'(20000));
        end
        "snap":
        if (read_args(1)) begin
          apb_read(arg[0][11:0], data, err);
          if (err) fail($sformatf("read of %h for a snapshot answered with pslverr", arg[0][11:0]));
          snapshot[int'(arg[0][11:0])] = data;
        end
        "same":
        if (read_args(1)) begin
          apb_read(arg[0][11:0], data, err);
          if (!snapshot.exists(int'(arg[0][11:0]))) fail($sformatf("no snapshot of %h", arg[0]));
          else if (err || data !== snapshot[int'(arg[0][11:0])]) begin
            fail($sformatf(
                 "read of %h: %h changed from %h", arg[0][11:0], data, snapshot[int'(arg[0][11:0])]
                 ));
          end
        end
        "rdnot":
        if (read_args(4)) read_never(arg[0][11:0], arg[1][31:0], arg[2][31:0], int'(arg[3]));
        "qscdelay": if (read_args(1)) u_jobs.set_delay(int'(arg[0]));
        "qscdrop": if (read_args(1)) u_jobs.set_drop_delay(int'(arg[0]));
        "qschold": if (read_args(1)) u_jobs.set_withhold(arg[0][0]);
        "live": if (read_args(1)) u_jobs.set_live(arg[0][NSTREAM-1:0]);
        "ackpre": if (read_args(1)) u_jobs.early_ack(int'(arg[0]));
        "qsctmo": if (read_args(1)) u_jobs.set_timeout(int'(arg[0]));
        "qscchk": if (read_args(2)) u_jobs.set_check(arg[0][NSTREAM-1:0], arg[1][0]);
        "qscunused": u_jobs.next_unused();
        "qscclr": u_jobs.clear_log();
        "qscwait": if (read_args(2)) qsc_wait(int'(arg[0]), longint'(arg[1]));
        "qscgrants":
        if (read_args(2)) begin
          if (u_jobs.grants() < int'(arg[0]) || u_jobs.grants() > int'(arg[1])) begin
            fail($sformatf("%0d quiesce grants, expected %0d to %0d", u_jobs.grants(), arg[0],
                           arg[1]));
          end
        end
        "qsclog": qsc_log();
        "qscreqs":
        if (read_args(2)) begin
          if (u_jobs.requests() < int'(arg[0]) || u_jobs.requests() > int'(arg[1])) begin
            fail($sformatf("%0d quiesce requests, expected %0d to %0d", u_jobs.requests(),
                           arg[0], arg[1]));
          end
        end
        "qscfree": if (read_args(1)) qsc_free(longint'(arg[0]));
        "ece": if (read_args(3)) u_ecc.correctable(int'(arg[0]), int'(arg[1]), int'(arg[2]));
        "eue": if (read_args(1)) u_ecc.uncorrectable(int'(arg[0]));
        "ecemask":
        if (read_args(3)) begin
          for (int m = 0; m < int'(NM); m++) begin
            if (arg[0][m]) u_ecc.correctable(m, int'(arg[1]), int'(arg[2]));
          end
        end
        "wrqsc": if (read_args(4)) timed_write(int'(arg[0]), arg[1][11:0], arg[2][31:0], arg[3][0]);
        "wrqscwait": while (timed_write_busy) @(posedge clk);
        "qsceither": qsc_either();
        "qscswitch": qsc_switch();
        "apbat":
        if (read_args(10)) begin
          transfer_at(int'(arg[0]), int'(arg[1][31:0]), arg[2][0], arg[3][11:0], arg[4][31:0],
                      int'(arg[5]), arg[6][1:0], arg[7][31:0], arg[8][31:0], arg[9][31:0]);
        end
        "when": answer_when();
        "agree": answers_agree();
        "race":
        if (read_args(12)) begin
          race(int'(arg[0]), arg[1], arg[2], int'(arg[3]), int'(arg[4]), int'(arg[5]),
               int'(arg[6][31:0]), arg[7][11:0], arg[8][11:0], arg[9][31:0], int'(arg[10]),
               int'(arg[11]));
        end
        "ans": if (read_args(2)) answer_check(int'(arg[0]), arg[1][0]);
        "rdans": if (read_args(2)) answer_read(arg[0][11:0], int'(arg[1]));
        "raceagree": race_agree();
        "ttorder": if (read_args(3)) tt_order(int'(arg[0]), longint'(arg[1]), int'(arg[2]));
        "ttmoves": if (read_args(2)) tt_moves(longint'(arg[0]), int'(arg[1]));
        "eccwait": while (u_ecc.busy()) @(posedge clk);
        "holdtrack": if (read_args(1)) hw_follow(arg[0][0]);
        "holdwin": if (read_args(3)) hw_arm(int'(arg[0]), int'(arg[1]) - 100, int'(arg[2]));
        "holdend": if (read_args(3)) hold_window_end(int'(arg[0]), int'(arg[1]), longint'(arg[2]));
        "irq":
        if (read_args(1)) begin
          if (irq !== arg[0][0]) fail($sformatf("irq_o is %b, expected %b", irq, arg[0][0]));
        end
        default: begin
          fail($sformatf("unknown command %s", command));
          return;
        end
      endcase
      if (command != "rst") @(posedge clk);
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test();
    end
  end

  function automatic void finish_test();
    $display("quiesce requests %0d, grants %0d", u_jobs.requests(), u_jobs.grants());
    if (u_jobs.errors() != 0) fail($sformatf("%0d quiesce handshake errors", u_jobs.errors()));
    if (u_tap.exact_gap != 0) tap_gap(0);
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL: %s (%0d errors)", test_name, first_error, errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  initial begin
    string path;
    cycle = 0;
    rst_n = 1'b0;
    post_en = 1'b0;
    post_budget = '0;
    dir_re = '0;
    dir_we = '0;
    dir_addr = '0;
    dir_wdata = '0;
    traffic_on = '0;
    port_check = '0;
    port_errors = 0;
    watch_on = '0;
    watch_solid = '0;
    background_on = 1'b0;
    background_busy = 1'b0;
    reset_count = 0;
    timed_write_busy = 1'b0;
    snap_scan_on = 1'b0;
    snap_scan_busy = 1'b0;
    link_waits = 0;
    link_launches = 0;
    link_refused_ready = 0;
    snap_loads = 0;
    snap_load_at = 0;
    snap_load_resets = 0;
    for (int v = 0; v < 256; v++) status_held_at[v] = -1;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      event_now[e] = -1;
      event_before[e] = -1;
    end
    retry_last = '0;
    fault_x_seen = 1'b0;
    for (int s = 0; s < NSTREAM; s++) retry_count[s] = 0;
    for (int m = 0; m < NH; m++) fw_state[m] = FW_SERVED;
    fw_on = 1'b0;
    hw_on = 1'b0;
    hw_track = 1'b0;
    fw_hits = '0;
    fw_inside = 0;
    mce_q = 1'b0;
    irq_q = 1'b0;
    fence_q = '0;
    raise_zero();
    errors = 0;
    first_error = "";
    for (int m = 0; m < NM; m++) begin
      first_access[m] = -1;
      last_access[m]  = -1;
    end
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("stim=%s", path)) begin
      fail("no +stim= file given");
      finish_test();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_test();
    end
    repeat (2) @(posedge clk);
    run_commands();
    finish_test();
  end

endmodule
