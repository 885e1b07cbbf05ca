module cmb_hub_collect
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type store_req_t = cmb_hub_store_req_t,
    parameter type store_rsp_t = cmb_hub_store_rsp_t,
    parameter type ebus_req_t = cmb_hub_ebus_req_t,
    parameter type ebus_rsp_t = cmb_hub_ebus_rsp_t,
    localparam int unsigned NENG = CFG.neng,
    localparam int unsigned NWORD = MACROS * CFG.neng
) (
    input logic clk_i,
    input logic rst_ni,

    // commands and settings
    input logic                start_i,
    input logic                abort_i,
    input logic [    NENG-1:0] mask_i,
    input logic [PERIOD_W-1:0] period_i,
    input logic                period_we_i,
    input logic                ready_i,
    input logic                other_busy_i,
    input logic                cmd_write_i,
    input logic                hold_i,

    // engines
    input logic [NENG-1:0] eng_rst_ni,

    // store flags
    input logic [NWORD-1:0] held_i,

    // engine bus
    output ebus_req_t ebus_req_o,
    input  ebus_rsp_t ebus_rsp_i,

    // store
    output store_req_t store_req_o,
    input  logic       store_gnt_i,
    input  store_rsp_t store_rsp_i,

    // results
    output logic                        busy_o,
    output logic                        armed_o,
    output logic                        periodic_o,
    output logic [NENG-1:0][MACROS-1:0] unrep_o,
    output logic                        done_o,
    output logic                        err_o,
    output logic                        changed_o,
    output logic                        parity_err_o
);

  localparam int unsigned ENG_W = (NENG > 1) ? $clog2(NENG) : 1;
  localparam int unsigned WORD_W = $clog2(NWORD);
  localparam logic [MACRO_IDX_W-1:0] LAST_MACRO = MACRO_IDX_W'(MACROS - 1);

  typedef enum logic [2:0] {
    C_IDLE,
    C_ARM,
    C_STATUS,
    C_REPAIR,
    C_ORIGIN,
    C_WAIT,
    C_END
  } cursor_e;

  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_WAIT,
    S_HAVE,
    S_WRITE
  } store_e;

  // lowest engine of a mask at or above an index
  function automatic logic [ENG_IDX_W:0] find_engine(logic [NENG-1:0] mask, int unsigned from);
    logic [ENG_IDX_W:0] found;
    found = '0;
    for (int e = NENG - 1; e >= 0; e--) begin
      if (mask[e] && e >= from) found = {1'b1, ENG_IDX_W'(e)};
    end
    return found;
  endfunction

  cursor_e                                phase_q;
  cursor_e                                phase_d;
  logic    [   ENG_IDX_W-1:0]             eng_q;
  logic    [   ENG_IDX_W-1:0]             eng_d;
  logic    [ MACRO_IDX_W-1:0]             macro_q;
  logic    [ MACRO_IDX_W-1:0]             macro_d;
  logic    [        NENG-1:0]             mask_q;
  logic                                   periodic_q;
  logic                                   abort_q;
  logic                                   cut_q;
  store_e                                 st_q;
  logic    [STORE_ADDR_W-1:0]             st_addr_q;
  logic    [            31:0]             st_word_q;
  logic                                   st_perr_q;
  logic    [            31:0]             repair_q;
  logic                                   pending_bit_q;
  logic                                   field_bit_q;
  logic                                   unrep_bit_q;
  logic                                   dec_q;
  logic    [STORE_ADDR_W-1:0]             dec_addr_q;
  logic    [       ENG_W-1:0]             dec_eng_q;
  logic    [ MACRO_IDX_W-1:0]             dec_macro_q;
  logic    [        NENG-1:0][MACROS-1:0] unrep_q;

  // period counter
  logic    [    PERIOD_W-1:0]             count_q;
  logic                                   due_q;
  logic                                   period_on;
  logic                                   reach;
  logic                                   arm;
  logic                                   go_ctrl;
  logic                                   go_periodic;
  logic                                   go;

  // A due periodic collect is armed for one cycle, in which it shows as busy, before it starts.
  // A command or window write that the register file takes in that cycle or the one before goes
  // first, and the collect waits for its end.
  assign period_on = period_i != '0;
  assign reach = period_on && ready_i && ({1'b0, count_q} + 1'b1 >= {1'b0, period_i});
  assign arm = due_q && phase_q == C_IDLE && ready_i && !other_busy_i && !start_i && !cmd_write_i &&
      !hold_i;
  assign go_ctrl = start_i && (phase_q == C_IDLE || phase_q == C_ARM);
  assign go_periodic = phase_q == C_ARM && ready_i && !other_busy_i && !start_i && !cmd_write_i &&
      !hold_i;
  assign go = go_ctrl || go_periodic;

  // The counter is loaded with two at a collect start, so that with the registered due flag and
  // the armed cycle a periodic collect starts COLLECT_PERIOD cycles after the last one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      due_q   <= 1'b0;
    end else begin
      if (period_we_i || (reach && !go)) count_q <= '0;
      else if (go) count_q <= PERIOD_W'(2);
      else if (period_on && ready_i) count_q <= count_q + PERIOD_W'(1);

      // a collect that falls due while another command runs waits for its end
      if (period_we_i || go_periodic) due_q <= 1'b0;
      else if (reach) due_q <= 1'b1;
    end
  end

  // cursor of the engine bus reads
  logic [ENG_IDX_W:0] first;
  logic [ENG_IDX_W:0] next;
  logic [STORE_ADDR_W-1:0] cur_word;
  logic in_macro;
  logic rst_now;
  logic abort_any;
  logic fail;
  logic data_ready;
  logic read_rsp;
  logic latch_repair;
  logic latch_origin;
  logic consume;
  logic skip;
  logic finish;

  assign first = find_engine(mask_i, 0);
  assign next = find_engine(mask_q, 32'(eng_q) + 1);
  assign cur_word = STORE_ADDR_W'({eng_q, 4'b0000}) + STORE_ADDR_W'({eng_q, 3'b000}) +
      STORE_ADDR_W'(macro_q);
  assign in_macro = phase_q == C_REPAIR || phase_q == C_ORIGIN || phase_q == C_WAIT;
  // an engine's reads end with the last ORIGIN read, so a reset while its store word is awaited
  // cuts nothing
  assign rst_now = (phase_q == C_STATUS || in_macro) &&
      !(phase_q == C_WAIT && macro_q == LAST_MACRO) && !eng_rst_ni[eng_q[ENG_W-1:0]];
  assign abort_any = abort_q || abort_i;
  assign fail = ebus_rsp_i.err || cut_q || rst_now;
  assign data_ready = (st_q == S_HAVE || (st_q == S_WAIT && read_rsp)) && st_addr_q == cur_word;

  always_comb begin
    phase_d      = phase_q;
    eng_d        = eng_q;
    macro_d      = macro_q;
    latch_repair = 1'b0;
    latch_origin = 1'b0;
    consume      = 1'b0;
    skip         = 1'b0;
    finish       = 1'b0;

    unique case (phase_q)
      C_IDLE, C_ARM: begin
        if (go) begin
          phase_d = first[ENG_IDX_W] ? C_STATUS : C_END;
          eng_d   = first[ENG_IDX_W-1:0];
          macro_d = '0;
        end else begin
          phase_d = arm ? C_ARM : C_IDLE;
        end
      end
      C_STATUS: begin
        if (ebus_rsp_i.done) begin
          skip = fail;
          if (!fail && ebus_rsp_i.rdata[ENG_STATUS_MEM_READY] && !abort_any) begin
            phase_d = C_REPAIR;
          end else begin
            phase_d = C_END;
          end
        end
      end
      C_REPAIR: begin
        if (ebus_rsp_i.done) begin
          skip = fail;
          latch_repair = 1'b1;
          phase_d = fail ? C_END : C_ORIGIN;
        end
      end
      C_ORIGIN: begin
        if (ebus_rsp_i.done) begin
          skip = fail;
          latch_origin = 1'b1;
          consume = !fail && data_ready;
          phase_d = fail ? C_END : C_WAIT;
        end
      end
      C_WAIT: begin
        consume = data_ready;
      end
      C_END: begin
        finish = st_q == S_IDLE && !dec_q;
        if (finish) phase_d = C_IDLE;
      end
      default: phase_d = C_IDLE;
    endcase

    // after a macro: the next one, or the next engine when the engine was cut, the last macro
    // was read or an abort came
    if (consume) begin
      skip = cut_q || rst_now;
      if (!skip && !abort_any && macro_q != LAST_MACRO) begin
        phase_d = C_REPAIR;
        macro_d = macro_q + MACRO_IDX_W'(1);
      end else begin
        phase_d = C_END;
      end
    end

    // next engine of the mask
    if (phase_d == C_END && !(phase_q inside {C_IDLE, C_ARM, C_END}) && !abort_any &&
        next[ENG_IDX_W]) begin
      phase_d = C_STATUS;
      eng_d   = next[ENG_IDX_W-1:0];
      macro_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= C_IDLE;
      eng_q      <= '0;
      macro_q    <= '0;
      mask_q     <= '0;
      periodic_q <= 1'b0;
      abort_q    <= 1'b0;
      cut_q      <= 1'b0;
    end else begin
      phase_q <= phase_d;
      eng_q   <= eng_d;
      macro_q <= macro_d;
      if (go) begin
        mask_q     <= mask_i;
        periodic_q <= go_periodic;
      end
      if (go || finish) abort_q <= 1'b0;
      else if (abort_i && phase_q != C_IDLE && phase_q != C_ARM) abort_q <= 1'b1;

      // a reset seen anywhere in an engine's reads cuts the rest of that engine
      if (eng_d != eng_q || phase_d == C_END || phase_d == C_IDLE) cut_q <= 1'b0;
      else if (rst_now) cut_q <= 1'b1;
    end
  end

  // read requests
  // The next read is shown in the cycle of a done, so that one read follows another with no idle
  // cycle on the bus. Both outcomes of the read are prepared from flops, and the answer only
  // chooses between them, which keeps the engine's answer a short path into the bus master.
  function automatic ebus_req_t read_req(cursor_e phase, logic [ENG_IDX_W-1:0] eng,
                                         logic [MACRO_IDX_W-1:0] macro);
    ebus_req_t req;
    req       = '0;
    req.valid = phase == C_STATUS || phase == C_REPAIR || phase == C_ORIGIN;
    req.eng   = eng;
    unique case (phase)
      C_REPAIR: req.addr = ENG_REPAIR0 + ENG_ADDR_W'({macro, 2'b00});
      C_ORIGIN: req.addr = ENG_ORIGIN0 + ENG_ADDR_W'({macro, 2'b00});
      default:  req.addr = ENG_STATUS;
    endcase
    return req;
  endfunction

  ebus_req_t leave_req;
  ebus_req_t macro_end_req;
  ebus_req_t good_req;
  ebus_req_t quiet_req;
  logic      good;

  assign leave_req = read_req(
      (!abort_any && next[ENG_IDX_W]) ? C_STATUS : C_END, next[ENG_IDX_W-1:0], '0
  );
  assign macro_end_req = (!cut_q && !rst_now && !abort_any && macro_q != LAST_MACRO) ? read_req(
      C_REPAIR, eng_q, macro_q + MACRO_IDX_W'(1)
  ) : leave_req;

  always_comb begin
    unique case (phase_q)
      C_STATUS: good_req = read_req(abort_any ? C_END : C_REPAIR, eng_q, '0);
      C_REPAIR: good_req = read_req(C_ORIGIN, eng_q, macro_q);
      default:  good_req = data_ready ? macro_end_req : '0;
    endcase
    unique case (phase_q)
      C_IDLE, C_ARM:
      quiet_req = read_req(go && first[ENG_IDX_W] ? C_STATUS : C_END, first[ENG_IDX_W-1:0], '0);
      C_WAIT: quiet_req = consume ? macro_end_req : '0;
      default: quiet_req = read_req(phase_q, eng_q, macro_q);
    endcase
  end

  assign good = !ebus_rsp_i.err && !cut_q && !rst_now &&
      (phase_q != C_STATUS || ebus_rsp_i.rdata[ENG_STATUS_MEM_READY]);
  assign ebus_req_o = !ebus_rsp_i.done ? quiet_req : good ? good_req : leave_req;

  // read data of the macro
  always_ff @(posedge clk_i) begin
    if (latch_repair) repair_q <= ebus_rsp_i.rdata;
    if (latch_origin) begin
      pending_bit_q <= ebus_rsp_i.rdata[ENG_ORIGIN_PENDING];
      field_bit_q   <= |ebus_rsp_i.rdata[ENG_ORIGIN_FIELD_MSB:0];
      unrep_bit_q   <= ebus_rsp_i.rdata[ENG_ORIGIN_UNREPAIRABLE];
    end
  end

  // decision on the store word, one cycle after both reads and the store read are in
  // A word whose entries all came from the fuse port is left alone, because after a load the
  // engine may still hold a word it was served before, which is no field repair.
  logic held_bit;
  logic dec_take;
  logic dec_write;

  always_comb begin
    held_bit = 1'b0;
    for (int unsigned w = 0; w < NWORD; w++) begin
      if (dec_addr_q == STORE_ADDR_W'(w)) held_bit = held_i[w];
    end
  end

  assign dec_take  = dec_q && !pending_bit_q && field_bit_q && !held_bit;
  assign dec_write = dec_take && !st_perr_q && repair_q != st_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q       <= 1'b0;
      dec_addr_q  <= '0;
      dec_eng_q   <= '0;
      dec_macro_q <= '0;
      unrep_q     <= '0;
    end else begin
      dec_q <= consume;
      if (consume) begin
        dec_addr_q  <= cur_word;
        dec_eng_q   <= eng_q[ENG_W-1:0];
        dec_macro_q <= macro_q;
      end
      if (dec_q) unrep_q[dec_eng_q][dec_macro_q] <= unrep_bit_q;
    end
  end

  // store reads and writes, one at a time
  // The store answers a write too, with the word it replaced. That answer comes before the one of
  // a read granted after the write, and is passed over.
  logic store_need;
  logic write_rsp_q;

  assign store_need = in_macro && !consume;
  assign read_rsp   = store_rsp_i.valid && !write_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_rsp_q <= 1'b0;
    else if (st_q == S_WRITE && store_gnt_i) write_rsp_q <= 1'b1;
    else if (store_rsp_i.valid) write_rsp_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q      <= S_IDLE;
      st_addr_q <= '0;
      st_perr_q <= 1'b0;
    end else begin
      unique case (st_q)
        S_IDLE: begin
          if (dec_write) begin
            st_q      <= S_WRITE;
            st_addr_q <= dec_addr_q;
          end else if (store_need) begin
            st_q      <= S_READ;
            st_addr_q <= cur_word;
          end
        end
        S_READ:  if (store_gnt_i) st_q <= S_WAIT;
        S_WAIT: begin
          if (read_rsp) begin
            st_perr_q <= store_rsp_i.perr;
            st_q      <= consume ? S_IDLE : S_HAVE;
          end
        end
        // a word read for an engine that was skipped is dropped
        S_HAVE:  if (consume || !in_macro || st_addr_q != cur_word) st_q <= S_IDLE;
        S_WRITE: begin
          if (store_gnt_i) begin
            if (store_need) begin
              st_q      <= S_READ;
              st_addr_q <= cur_word;
            end else begin
              st_q <= S_IDLE;
            end
          end
        end
        default: st_q <= S_IDLE;
      endcase
    end
  end

  // the word read, then the repair word to write
  always_ff @(posedge clk_i) begin
    if (st_q == S_WAIT && read_rsp) st_word_q <= store_rsp_i.rdata;
    else if (st_q == S_IDLE && dec_write) st_word_q <= repair_q;
  end

  // A fuse answer in flight for the word can set HELD after the decision. The write then turns
  // into a read whose answer is dropped, so a held word is never written.
  logic write_held;

  always_comb begin
    write_held = 1'b0;
    for (int unsigned w = 0; w < NWORD; w++) begin
      if (st_addr_q == STORE_ADDR_W'(w)) write_held = held_i[w];
    end
  end

  always_comb begin
    store_req_o           = '0;
    store_req_o.valid     = st_q == S_READ || st_q == S_WRITE;
    store_req_o.write     = st_q == S_WRITE && !write_held;
    store_req_o.set_dirty = st_q == S_WRITE && !write_held;
    store_req_o.addr      = st_addr_q;
    store_req_o.wdata     = st_word_q;
  end

  // results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o       <= 1'b0;
      err_o        <= 1'b0;
      changed_o    <= 1'b0;
      parity_err_o <= 1'b0;
    end else begin
      done_o       <= finish;
      err_o        <= skip;
      changed_o    <= st_q == S_WRITE && store_gnt_i && !write_held;
      parity_err_o <= dec_take && st_perr_q;
    end
  end

  assign busy_o     = phase_q != C_IDLE;
  assign armed_o    = phase_q == C_ARM;
  assign periodic_o = phase_q == C_ARM || (phase_q != C_IDLE && periodic_q);
  assign unrep_o    = unrep_q;

`ifndef SYNTHESIS
  // disable iff reads the reset as a synchronous input
  // verilator lint_off SYNCASYNCNET
  // a word the collector writes is not held, not pending and had no parity error
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_req_o.valid && store_req_o.write |-> !held_i[store_req_o.addr[WORD_W-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_q |-> st_q == S_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_write |-> !pending_bit_q && field_bit_q && !st_perr_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_req_o.valid |-> 32'(store_req_o.addr) < NWORD);

  // the request is the one of the next cursor
  ebus_req_t cursor_req;

  assign cursor_req = read_req(phase_d, eng_d, macro_d);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ebus_req_o.valid == cursor_req.valid &&
                   (!cursor_req.valid || ebus_req_o == cursor_req));

  // one read at a time, to an engine of the mask, held until done, in whose cycle the next
  // one shows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ebus_req_o.valid && !go |-> 32'(ebus_req_o.eng) < NENG && mask_q[ebus_req_o.eng[ENG_W-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ebus_req_o.valid && !ebus_rsp_i.done |=> ebus_rsp_i.done || $stable(
      ebus_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ebus_rsp_i.done |-> phase_q inside {C_STATUS, C_REPAIR, C_ORIGIN});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_req_o.valid && !store_gnt_i |=> $stable(
      store_req_o
  ));

  // a collect only starts when no other command runs and ends with its done
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_periodic |-> !other_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_periodic |-> !hold_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> phase_q == C_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q == C_IDLE |-> st_q == S_IDLE && !dec_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
