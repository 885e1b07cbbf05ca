module cmb_hub_regs
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type bus_req_t = cmb_pkg::cmb_bus_req_t,
    parameter type bus_rsp_t = cmb_pkg::cmb_bus_rsp_t,
    parameter type store_req_t = cmb_hub_store_req_t,
    parameter type store_rsp_t = cmb_hub_store_rsp_t,
    parameter type ebus_req_t = cmb_hub_ebus_req_t,
    parameter type ebus_rsp_t = cmb_hub_ebus_rsp_t,
    parameter type regs_in_t = cmb_hub_regs_in_t,
    parameter type regs_out_t = cmb_hub_regs_out_t,
    localparam int unsigned STATUS_W = 16,
    localparam int unsigned NENG = CFG.neng
) (
    input logic clk_i,
    input logic rst_ni,

    // engine resets
    input logic [NENG-1:0] eng_rst_ni,

    // apb4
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

    // bridge
    input  bus_req_t bus_req_i,
    output logic     bus_ack_o,
    output bus_rsp_t bus_rsp_o,

    // engine bus
    output ebus_req_t pass_req_o,
    input  ebus_rsp_t pass_rsp_i,

    // store window
    output store_req_t store_req_o,
    input  logic       store_gnt_i,
    input  store_rsp_t store_rsp_i,

    // units
    input  regs_in_t  regs_i,
    output regs_out_t regs_o,

    // tap status snapshot
    output logic [STATUS_W-1:0] status_word_o,

    // outputs of the block
    output logic irq_o,
    output logic hub_err_o
);

  localparam int unsigned ENG_W = (NENG > 1) ? $clog2(NENG) : 1;
  localparam int unsigned NPORT = 2 * CFG.neng + CFG.nchild;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned REGION_W = 4;
  localparam logic [EVENT_W-1:0] EVENT_BITS = '1;
  localparam logic [NENG-1:0] MASK_RESET = '1;

  // word index of each register
  localparam logic [INDEX_W-1:0] IDX_ID = 10'h000;
  localparam logic [INDEX_W-1:0] IDX_CTRL = 10'h001;
  localparam logic [INDEX_W-1:0] IDX_MASK = 10'h002;
  localparam logic [INDEX_W-1:0] IDX_PERIOD = 10'h003;
  localparam logic [INDEX_W-1:0] IDX_STATUS = 10'h004;
  localparam logic [INDEX_W-1:0] IDX_EVENT = 10'h005;
  localparam logic [INDEX_W-1:0] IDX_IRQ_EN = 10'h006;
  localparam logic [INDEX_W-1:0] IDX_FUSE_NEXT = 10'h007;
  localparam logic [INDEX_W-1:0] IDX_LOAD_ERR_CNT = 10'h008;
  localparam logic [INDEX_W-1:0] IDX_ERR = 10'h009;
  localparam logic [INDEX_W-1:0] IDX_LINK = 10'h00A;

  // groups of eight words: DIRTYe, HELDe and UNREPe
  localparam logic [INDEX_W-4:0] GRP_DIRTY = 7'h02;
  localparam logic [INDEX_W-4:0] GRP_HELD = 7'h03;
  localparam logic [INDEX_W-4:0] GRP_UNREP = 7'h04;

  // STORE occupies index 256 to 511, engine in bits 7:5 and macro in bits 4:0
  localparam logic [1:0] GRP_STORE = 2'b01;

  // CTRL bits
  localparam int unsigned CTRL_COLLECT = 0;
  localparam int unsigned CTRL_PROGRAM = 1;
  localparam int unsigned CTRL_RELOAD = 2;
  localparam int unsigned CTRL_ABORT = 3;

  // a write that a due periodic collect gives way to when it is taken: a command other than ABORT,
  // or a store window write
  function automatic logic holds_collect(logic [INDEX_W-1:0] index, logic [31:0] wdata);
    logic ctrl_cmd;
    logic store_word;
    ctrl_cmd = index == IDX_CTRL && wdata inside {32'h1, 32'h2, 32'h4};
    store_word = index[INDEX_W-1:INDEX_W-2] == GRP_STORE && 32'(index[7:5]) < NENG &&
        32'(index[4:0]) < MACROS;
    return ctrl_cmd || store_word;
  endfunction

  // register state
  logic         [    NENG-1:0] mask_q;
  logic         [PERIOD_W-1:0] period_q;
  logic         [ EVENT_W-1:0] event_q;
  logic         [ EVENT_W-1:0] irq_en_q;
  logic                        hub_err_q;
  logic                        irq_q;
  logic                        collect_q;
  logic                        prog_q;
  logic                        reload_q;
  logic                        abort_q;
  logic                        period_we_q;
  logic                        cmd_pend_q;
  cmb_hub_cmd_e                pend_cmd_q;
  logic         [STATUS_W-1:0] status_word_q;

  // apb request
  // The request is taken in the setup phase, so that the decode starts from flops and not from
  // the APB ports. A pass-through request goes to the engine bus in that same cycle, so the bus
  // can start its transfer in the first access cycle.
  logic                        apb_take;
  logic                        apb_req_q;
  logic                        apb_ready_q;
  logic                        apb_err_q;
  logic         [        31:0] apb_rdata_q;
  logic                        apb_write_q;
  logic         [ INDEX_W-1:0] apb_index_q;
  logic         [        31:0] apb_wdata_q;
  logic                        apb_strb_ok_q;
  logic                        apb_unmapped_q;
  logic                        apb_hold_q;
  logic                        apb_pass_q;
  logic         [REGION_W-1:0] region;
  logic                        region_pass;
  logic                        region_unmapped;
  logic         [   ENG_W-1:0] region_eng;
  logic                        pass_in_reset;
  logic                        apb_orphan;
  logic                        apb_done;

  // An access phase with no setup taken is a transfer that rst_ni cut. It may have acted before
  // the reset, so it is answered with an error and never carried out again.
  assign apb_take   = psel_i & ~penable_i & ~apb_req_q & ~apb_ready_q;
  assign apb_orphan = psel_i & penable_i & ~apb_req_q & ~apb_ready_q;
  assign region = paddr_i[15:12];
  assign region_pass = region != '0 && 32'(region) <= NENG;
  assign region_unmapped = 32'(region) > NENG;
  assign region_eng = ENG_W'(region - REGION_W'(1));

  // A pass-through to an engine in reset is answered in the first access cycle and never
  // reaches the engine bus.
  assign pass_in_reset = apb_take && region_pass && !eng_rst_ni[region_eng];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_req_q  <= 1'b0;
      apb_pass_q <= 1'b0;
    end else if (apb_take && !pass_in_reset) begin
      apb_req_q  <= 1'b1;
      apb_pass_q <= region_pass;
    end else if (apb_done) begin
      apb_req_q  <= 1'b0;
      apb_pass_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_take) begin
      apb_write_q    <= pwrite_i;
      apb_index_q    <= paddr_i[11:2];
      apb_wdata_q    <= pwdata_i;
      apb_strb_ok_q  <= pstrb_i == 4'hF;
      apb_unmapped_q <= region_unmapped;
      apb_hold_q     <= pwrite_i && pstrb_i == 4'hF && !region_unmapped &&
          holds_collect(paddr_i[11:2], pwdata_i);
    end
  end

  // pass-through to the engine bus
  ebus_req_t pass_now;
  ebus_req_t pass_q;

  always_comb begin
    pass_now       = '0;
    pass_now.valid = apb_take && region_pass && !pass_in_reset;
    pass_now.write = pwrite_i;
    pass_now.eng   = ENG_IDX_W'(region - REGION_W'(1));
    pass_now.addr  = {paddr_i[11:2], 2'b00};
    pass_now.wdata = pwdata_i;
    pass_now.strb  = pstrb_i;
    pass_now.prot  = pprot_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
    end else if (pass_now.valid) begin
      pass_q <= pass_now;
    end else if (pass_rsp_i.done) begin
      pass_q.valid <= 1'b0;
    end
  end

  // the request falls in the cycle of its done, as the engine bus expects
  always_comb begin
    pass_req_o = apb_pass_q ? pass_q : pass_now;
    if (pass_rsp_i.done) pass_req_o.valid = 1'b0;
  end

  // access select, apb first
  // A store window access holds the select until the store answers. A pass-through access does
  // not use it, so the bridge is served meanwhile.
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_REQ,
    WIN_WAIT
  } win_state_e;

  win_state_e                    win_state_q;
  logic                          win_tap_q;
  logic                          win_write_q;
  logic       [STORE_ADDR_W-1:0] win_addr_q;
  logic       [            31:0] win_wdata_q;
  logic                          win_free;
  logic                          win_done;
  logic                          tap_ack_q;
  logic                          tap_err_q;
  logic       [            31:0] tap_rdata_q;
  logic                          apb_access;
  logic                          tap_access;
  logic                          acc_valid;
  logic                          acc_write;
  logic       [     INDEX_W-1:0] acc_index;
  logic       [            31:0] acc_wdata;
  logic                          acc_strb_ok;
  logic                          acc_unmapped;

  assign win_free = win_state_q == WIN_IDLE;
  assign apb_access = apb_req_q && !apb_pass_q && win_free;
  assign tap_access = bus_req_i.valid && !tap_ack_q && !apb_access && win_free;
  assign acc_valid = apb_access || tap_access;
  assign acc_write = apb_access ? apb_write_q : bus_req_i.write;
  assign acc_index = apb_access ? apb_index_q : bus_req_i.addr[11:2];
  assign acc_wdata = apb_access ? apb_wdata_q : bus_req_i.wdata;
  assign acc_strb_ok = !apb_access || apb_strb_ok_q;
  assign acc_unmapped = apb_access && apb_unmapped_q;

  // decode
  logic                    in_fixed;
  logic                    in_group;
  logic                    group_ok;
  logic                    in_store;
  logic                    store_ok;
  logic [   ENG_IDX_W-1:0] store_eng;
  logic [ MACRO_IDX_W-1:0] store_macro;
  logic [STORE_ADDR_W-1:0] store_addr;

  assign in_fixed = acc_index <= IDX_LINK;
  assign in_group = acc_index[INDEX_W-1:3] inside {GRP_DIRTY, GRP_HELD, GRP_UNREP};
  assign group_ok = 32'(acc_index[2:0]) < NENG;
  assign in_store = acc_index[INDEX_W-1:INDEX_W-2] == GRP_STORE;
  assign store_eng = acc_index[7:5];
  assign store_macro = acc_index[4:0];
  assign store_ok = 32'(store_eng) < NENG && 32'(store_macro) < MACROS;
  assign store_addr = STORE_ADDR_W'({store_eng, 4'b0000}) + STORE_ADDR_W'({store_eng, 3'b000}) +
      STORE_ADDR_W'(store_macro);

  // unit state seen by the rules
  logic         load_active;
  logic         cmd_active;
  logic         busy;
  cmb_hub_cmd_e cmd;

  // A due periodic collect in its armed cycle shows as busy but refuses nothing, and it gives way
  // to a command or window write taken in that cycle.
  assign load_active = regs_i.loading || !regs_i.ready;
  assign cmd_active = (regs_i.collect_busy && !regs_i.collect_armed) || regs_i.fuse_busy ||
      cmd_pend_q;
  assign busy = cmd_active || regs_i.collect_armed;

  always_comb begin
    if (regs_i.collect_busy) cmd = CMD_COLLECT;
    else if (regs_i.fuse_busy) cmd = regs_i.fuse_cmd;
    else if (cmd_pend_q) cmd = pend_cmd_q;
    else cmd = CMD_NONE;
  end

  // write rules
  logic mapped;
  logic writable;
  logic rule_refuse;
  logic ctrl_one;
  logic refuse;
  logic wr_ok;
  logic win_start;

  assign ctrl_one = acc_wdata inside {32'h1, 32'h2, 32'h4, 32'h8};

  always_comb begin
    mapped      = 1'b0;
    writable    = 1'b0;
    rule_refuse = 1'b0;
    if (in_fixed) begin
      mapped = 1'b1;
      unique case (acc_index)
        IDX_CTRL: begin
          writable = 1'b1;
          rule_refuse = !ctrl_one || (acc_wdata[CTRL_ABORT-1:0] != '0 && (cmd_active || load_active));
        end
        IDX_MASK, IDX_PERIOD, IDX_EVENT, IDX_IRQ_EN, IDX_ERR: writable = 1'b1;
        default: ;
      endcase
    end else if (in_group) begin
      mapped = group_ok;
    end else if (in_store) begin
      mapped      = store_ok;
      writable    = 1'b1;
      rule_refuse = load_active || (acc_write && cmd_active);
    end
    if (acc_unmapped) mapped = 1'b0;
  end

  assign refuse = acc_valid &&
      (!mapped || (in_store && rule_refuse) ||
       (acc_write && (!writable || !acc_strb_ok || rule_refuse)));
  assign wr_ok = acc_valid && acc_write && !refuse;
  assign win_start = acc_valid && in_store && !refuse;

  // read mux
  logic [31:0] read_word;

  always_comb begin
    read_word = '0;
    if (acc_unmapped) begin
      read_word = '0;
    end else if (in_fixed) begin
      unique case (acc_index)
        IDX_ID: read_word = HUB_ID;
        IDX_MASK: read_word[NENG-1:0] = mask_q;
        IDX_PERIOD: read_word[PERIOD_W-1:0] = period_q;
        IDX_STATUS: begin
          read_word[0]   = regs_i.ready;
          read_word[1]   = busy;
          read_word[3:2] = cmd;
          read_word[4]   = regs_i.loading;
          read_word[5]   = regs_i.collect_periodic;
          read_word[6]   = hub_err_q;
        end
        IDX_EVENT: read_word[EVENT_W-1:0] = event_q;
        IDX_IRQ_EN: read_word[EVENT_W-1:0] = irq_en_q;
        IDX_FUSE_NEXT: read_word[FUSE_NEXT_W-1:0] = regs_i.fuse_next;
        IDX_LOAD_ERR_CNT: read_word[LOAD_ERR_W-1:0] = regs_i.load_err_cnt;
        IDX_ERR: read_word[0] = hub_err_q;
        IDX_LINK: read_word[NPORT-1:0] = regs_i.link[NPORT-1:0];
        default: ;
      endcase
    end else if (in_group && group_ok) begin
      unique case (acc_index[INDEX_W-1:3])
        GRP_DIRTY: read_word[MACROS-1:0] = regs_i.dirty[acc_index[2:0]];
        GRP_HELD:  read_word[MACROS-1:0] = regs_i.held[acc_index[2:0]];
        default:   read_word[MACROS-1:0] = regs_i.unrep[acc_index[2:0]];
      endcase
    end
  end

  // store window
  // The access is copied in every cycle in which the window is free, so that the write rules
  // stay off the enable of these flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WIN_IDLE;
      win_tap_q   <= 1'b0;
      win_write_q <= 1'b0;
      win_addr_q  <= '0;
      win_wdata_q <= '0;
    end else begin
      if (win_free) begin
        win_tap_q   <= !apb_access;
        win_write_q <= acc_write;
        win_addr_q  <= store_addr;
        win_wdata_q <= acc_wdata;
      end
      unique case (win_state_q)
        WIN_IDLE: if (win_start) win_state_q <= WIN_REQ;
        WIN_REQ:  if (store_gnt_i) win_state_q <= WIN_WAIT;
        WIN_WAIT: if (store_rsp_i.valid) win_state_q <= WIN_IDLE;
        default:  win_state_q <= WIN_IDLE;
      endcase
    end
  end

  // The store sets DIRTY on a write only when the word changes or had a parity error, so one
  // access serves a window write.
  always_comb begin
    store_req_o           = '0;
    store_req_o.valid     = win_state_q == WIN_REQ;
    store_req_o.write     = win_write_q;
    store_req_o.set_dirty = win_write_q;
    store_req_o.set_held  = win_write_q;
    store_req_o.addr      = win_addr_q;
    store_req_o.wdata     = win_wdata_q;
  end

  logic win_parity;

  assign win_done   = win_state_q == WIN_WAIT && store_rsp_i.valid;
  assign win_parity = win_done && !win_write_q && store_rsp_i.perr;

  // events
  logic [EVENT_W-1:0] event_set;
  logic [EVENT_W-1:0] event_clear;
  logic [EVENT_W-1:0] event_d;
  logic [EVENT_W-1:0] irq_en_d;
  logic               hub_err_d;

  always_comb begin
    event_set = '0;
    event_set[EV_LOAD_DONE] = regs_i.load_done;
    event_set[EV_LOAD_ERR] = regs_i.load_err;
    event_set[EV_COLLECT_DONE] = regs_i.collect_done;
    event_set[EV_COLLECT_ERR] = regs_i.collect_err;
    event_set[EV_CHANGED] = regs_i.changed;
    event_set[EV_PROG_DONE] = regs_i.prog_done;
    event_set[EV_PROG_FAIL] = regs_i.prog_fail;
    event_set[EV_FUSE_FULL] = regs_i.fuse_full;
    event_set[EV_PARITY_ERR] = regs_i.parity_err || win_parity;
    event_set[EV_CMD_REJECT] = refuse;
    event_set[EV_LINK_REFUSED] = regs_i.link_refused;
    event_set[EV_LINK_LOST] = regs_i.link_lost;
    event_clear = (wr_ok && acc_index == IDX_EVENT) ? acc_wdata[EVENT_W-1:0] : '0;
    event_d = (event_q & ~event_clear) | event_set;
    irq_en_d = (wr_ok && acc_index == IDX_IRQ_EN) ? acc_wdata[EVENT_W-1:0] & EVENT_BITS : irq_en_q;
    hub_err_d = (hub_err_q && !(wr_ok && acc_index == IDX_ERR && acc_wdata[0])) ||
        event_set[EV_PROG_FAIL] || event_set[EV_PARITY_ERR];
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q    <= MASK_RESET;
      period_q  <= '0;
      event_q   <= '0;
      irq_en_q  <= '0;
      hub_err_q <= 1'b0;
      irq_q     <= 1'b0;
    end else begin
      event_q   <= event_d;
      irq_en_q  <= irq_en_d;
      hub_err_q <= hub_err_d;
      irq_q     <= |(event_d & irq_en_d);
      if (wr_ok) begin
        unique case (acc_index)
          IDX_MASK: mask_q <= acc_wdata[NENG-1:0];
          IDX_PERIOD: period_q <= acc_wdata[PERIOD_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // writes that hold off a due periodic collect
  // The term reaches the collector's start and the engine bus master, so the APB part is decoded
  // in the setup phase and neither part goes through the access select. It equals a command start
  // or a window write start.
  logic tap_hold;
  logic collect_hold;

  assign tap_hold = bus_req_i.write && holds_collect(bus_req_i.addr[11:2], bus_req_i.wdata);
  assign collect_hold = ((apb_access && apb_hold_q) || (tap_access && tap_hold)) && !cmd_active &&
      !load_active;

  // commands
  // An accepted command counts as running from its write until its unit shows it, so a second
  // command or a window write in between is refused.
  logic ctrl_write;
  logic cmd_start;

  assign ctrl_write = wr_ok && acc_index == IDX_CTRL;
  assign cmd_start  = ctrl_write && acc_wdata[CTRL_ABORT-1:0] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_q   <= 1'b0;
      prog_q      <= 1'b0;
      reload_q    <= 1'b0;
      abort_q     <= 1'b0;
      period_we_q <= 1'b0;
      cmd_pend_q  <= 1'b0;
      pend_cmd_q  <= CMD_NONE;
    end else begin
      collect_q   <= ctrl_write && acc_wdata[CTRL_COLLECT];
      prog_q      <= ctrl_write && acc_wdata[CTRL_PROGRAM];
      reload_q    <= ctrl_write && acc_wdata[CTRL_RELOAD];
      abort_q     <= ctrl_write && acc_wdata[CTRL_ABORT];
      period_we_q <= wr_ok && acc_index == IDX_PERIOD;
      if (cmd_start) begin
        cmd_pend_q <= 1'b1;
        if (acc_wdata[CTRL_COLLECT]) pend_cmd_q <= CMD_COLLECT;
        else if (acc_wdata[CTRL_PROGRAM]) pend_cmd_q <= CMD_PROGRAM;
        else pend_cmd_q <= CMD_RELOAD;
      end else if (!(collect_q || prog_q || reload_q) &&
                   (regs_i.collect_busy || regs_i.fuse_busy || regs_i.collect_done ||
                    regs_i.prog_done || regs_i.load_done)) begin
        cmd_pend_q <= 1'b0;
        pend_cmd_q <= CMD_NONE;
      end
    end
  end

  always_comb begin
    regs_o                        = '0;
    regs_o.collect                = collect_q;
    regs_o.prog                   = prog_q;
    regs_o.reload                 = reload_q;
    regs_o.abort                  = abort_q;
    regs_o.collect_mask[NENG-1:0] = mask_q;
    regs_o.collect_period         = period_q;
    regs_o.period_we              = period_we_q;
    regs_o.window_busy            = !win_free && win_write_q;
    regs_o.collect_hold           = collect_hold;
  end

  // responses
  logic apb_reg_done;
  logic tap_reg_done;

  assign apb_reg_done = apb_access && !win_start;
  assign tap_reg_done = tap_access && !win_start;
  assign apb_done = apb_reg_done || (win_done && !win_tap_q) || (apb_pass_q && pass_rsp_i.done);

  // A refused read is unmapped or a window access and already reads zero, which keeps the write
  // rules off the read data path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ready_q <= 1'b0;
      apb_err_q   <= 1'b0;
      apb_rdata_q <= '0;
      tap_ack_q   <= 1'b0;
      tap_err_q   <= 1'b0;
      tap_rdata_q <= '0;
    end else begin
      apb_ready_q <= apb_done || pass_in_reset || apb_orphan;
      tap_ack_q   <= tap_reg_done || (win_done && win_tap_q);
      if (apb_reg_done) begin
        apb_err_q   <= refuse;
        apb_rdata_q <= acc_write ? '0 : read_word;
      end else if (win_done && !win_tap_q) begin
        apb_err_q   <= !win_write_q && store_rsp_i.perr;
        apb_rdata_q <= win_write_q ? '0 : store_rsp_i.rdata;
      end else if (pass_in_reset || apb_orphan) begin
        apb_err_q   <= 1'b1;
        apb_rdata_q <= '0;
      end else if (apb_pass_q && pass_rsp_i.done) begin
        apb_err_q   <= pass_rsp_i.err;
        apb_rdata_q <= apb_write_q ? '0 : pass_rsp_i.rdata;
      end
      if (tap_reg_done) begin
        tap_err_q   <= refuse;
        tap_rdata_q <= acc_write ? '0 : read_word;
      end else if (win_done && win_tap_q) begin
        tap_err_q   <= !win_write_q && store_rsp_i.perr;
        tap_rdata_q <= win_write_q ? '0 : store_rsp_i.rdata;
      end
    end
  end

  assign pready_o        = apb_ready_q;
  assign pslverr_o       = apb_ready_q && apb_err_q;
  assign prdata_o        = apb_rdata_q;
  assign bus_ack_o       = tap_ack_q;
  assign bus_rsp_o.err   = tap_err_q;
  assign bus_rsp_o.rdata = tap_rdata_q;
  assign irq_o           = irq_q;
  assign hub_err_o       = hub_err_q;

  // tap snapshot, taken from one cycle
  logic [STATUS_W-1:0] status_word_d;

  always_comb begin
    status_word_d    = '0;
    status_word_d[3] = regs_i.ready;
    status_word_d[4] = busy;
    status_word_d[5] = regs_i.loading;
    status_word_d[6] = hub_err_q;
    status_word_d[7] = irq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_word_q <= '0;
    else status_word_q <= status_word_d;
  end

  assign status_word_o = status_word_q;

`ifndef SYNTHESIS
  // disable iff reads the reset as a synchronous input
  // verilator lint_off SYNCASYNCNET
  // apb
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_q |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   psel_i && penable_i && !pready_o |=> psel_i && penable_i &&
                   $stable(
      {pwrite_i, paddr_i, pwdata_i, pstrb_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pwrite_i |-> prdata_o == '0);

  // bridge
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_ack_o |-> bus_req_i.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_ack_o |=> !bus_ack_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bus_req_i.valid && !bus_ack_o |=> bus_req_i.valid && $stable(
      bus_req_i
  ));

  // one access a cycle, and requests held until answered
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(apb_access && tap_access));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_req_o.valid && !store_gnt_i |=> $stable(
      store_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_req_o.valid |-> apb_pass_q || apb_take);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_rsp_i.done |-> apb_pass_q);

  // commands only from accepted writes, never on top of a running one or a load
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_start |-> !cmd_active && !load_active && !win_start);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {regs_o.collect, regs_o.prog, regs_o.reload, regs_o.abort}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   regs_o.collect || regs_o.prog || regs_o.reload |-> $past(
      cmd_start
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   collect_hold == (cmd_start || (win_start && acc_write)));

  // window writes only while no command or load runs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_start && acc_write |-> !cmd_active && !load_active);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(event_q & irq_en_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
