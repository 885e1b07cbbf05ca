module cmb_hub_fuse
  import cmb_hub_pkg::*;
#(
    parameter cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT,
    parameter type store_req_t = cmb_hub_store_req_t,
    parameter type store_rsp_t = cmb_hub_store_rsp_t,
    localparam int unsigned NWORD = MACROS * CFG.neng,
    localparam int unsigned FUSE_ADDR_W = $clog2(CFG.fuse_words)
) (
    input logic clk_i,
    input logic rst_ni,

    // accepted commands
    input logic prog_i,
    input logic reload_i,
    input logic abort_i,

    // store
    input  logic       [NWORD-1:0] dirty_i,
    output store_req_t             store_req_o,
    input  logic                   store_gnt_i,
    input  store_rsp_t             store_rsp_i,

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

    // status and events
    output logic                           ready_o,
    output logic                           loading_o,
    output logic                           busy_o,
    output cmb_hub_cmd_e                   cmd_o,
    output logic         [FUSE_NEXT_W-1:0] fuse_next_o,
    output logic         [ LOAD_ERR_W-1:0] load_err_cnt_o,
    output logic                           load_done_o,
    output logic                           load_err_o,
    output logic                           prog_done_o,
    output logic                           prog_fail_o,
    output logic                           fuse_full_o,
    output logic                           parity_err_o
);

  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned FUSE_WORDS = CFG.fuse_words;
  localparam int unsigned WORD_IDX_W = $clog2(NWORD + 1);
  localparam int unsigned LOAD_IDX_W = FUSE_ADDR_W + 1;
  localparam logic [LOAD_ERR_W-1:0] LOAD_ERR_MAX = '1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CLEAR,
    ST_LOAD,
    ST_LOAD_END,
    ST_FIND,
    ST_WORD,
    ST_HEADER,
    ST_PAIR,
    ST_OP,
    ST_CHECK,
    ST_CLEAN,
    ST_END
  } state_e;

  // fuse operations of one record attempt
  typedef enum logic [3:0] {
    OP_PRE_HDR,
    OP_PRE_REP,
    OP_PG_REP,
    OP_PG_BODY,
    OP_RB_REP,
    OP_RB_BODY,
    OP_PG_MARK,
    OP_RB_HDR,
    OP_PG_VOID
  } op_e;

  state_e state_q;
  cmb_hub_cmd_e cmd_q;
  logic ready_q;

  // fuse requests
  logic rd_req_q;
  logic pg_req_q;
  logic [FUSE_ADDR_W-1:0] fuse_addr_q;
  logic [31:0] pg_data_q;
  logic rd_ack;
  logic pg_ack;

  // store request, held until granted
  store_req_t st_req_q;
  logic st_gnt;

  // load
  logic [WORD_IDX_W-1:0] clear_idx_q;
  logic [LOAD_IDX_W-1:0] load_idx_q;
  logic [31:0] hdr_q;
  logic hdr_err_q;
  logic [31:0] rep_q;
  logic rep_err_q;
  logic [FUSE_ADDR_W-1:0] pair_q;
  logic chk_q;
  logic [FUSE_NEXT_W-1:0] load_next_q;
  logic [LOAD_ERR_W-1:0] err_cnt_q;
  logic pair_blank;
  logic pair_void;
  logic pair_fields;
  logic pair_crc;
  logic pair_valid;
  logic rec_q;
  logic blank_q;
  logic void_q;
  logic fields_ok_q;
  logic crc_ok_q;
  logic [FUSE_ADDR_W-1:0] rec_pair_q;
  logic [STORE_ADDR_W-1:0] rec_addr_q;
  logic [31:0] rec_data_q;
  logic load_issue;
  logic load_drained;

  // program
  logic [WORD_IDX_W-1:0] walk_idx_q;
  logic [2**WORD_IDX_W-1:0] dirty_pad;
  logic [ENG_IDX_W-1:0] walk_eng_q;
  logic [MACRO_IDX_W-1:0] walk_macro_q;
  logic [FUSE_NEXT_W-1:0] fuse_next_q;
  logic [31:0] repair_q;
  cmb_hub_header_t header_q;
  logic [31:0] body;
  op_e op_q;
  logic retry_q;
  logic written_q;
  logic abort_q;
  logic pass_q;
  logic [31:0] ack_data_q;
  logic ack_err_q;
  logic [31:0] expect_word;
  logic ack_differs;
  logic pair_full;
  logic launch;
  op_e launch_op;

  // events
  logic prog_done_q;
  logic prog_fail_q;
  logic fuse_full_q;
  logic parity_err_q;

  assign dirty_pad = (2 ** WORD_IDX_W)'(dirty_i);
  assign rd_ack = rd_req_q && fuse_rd_ack_i;
  assign pg_ack = pg_req_q && fuse_pg_ack_i;
  assign st_gnt = st_req_q.valid && store_gnt_i;

  // pair classes
  always_comb begin
    cmb_hub_header_t hdr;
    hdr = cmb_hub_header_t'(hdr_q);
    pair_blank = (hdr_q == '0) && (rep_q == '0) && !hdr_err_q && !rep_err_q;
    pair_void = !hdr_err_q && hdr.void_bit;
    pair_fields = !hdr_err_q && !rep_err_q && (hdr.marker == 2'b11) && !hdr.void_bit &&
        (hdr.reserved == '0) && (32'(hdr.eng) < NENG) && (32'(hdr.macro) < MACROS);
    pair_crc = (hdr.crc == record_crc(hdr.eng, hdr.macro, rep_q));
  end

  assign pair_valid = fields_ok_q && crc_ok_q;

  // next load read; a repair word is read only when no record waits for the store
  assign load_issue = (state_q == ST_LOAD) && (!rd_req_q || rd_ack) &&
      (32'(load_idx_q) < FUSE_WORDS) &&
      !(load_idx_q[0] && (chk_q || rec_q || st_req_q.valid));
  assign load_drained = (state_q == ST_LOAD) && (32'(load_idx_q) == FUSE_WORDS) && !rd_req_q &&
      !chk_q && !rec_q && !st_req_q.valid;

  // program steps
  assign body = {16'd0, header_q.eng, header_q.macro, header_q.crc};
  assign pair_full = 32'(fuse_next_q) + 2 > FUSE_WORDS;

  always_comb begin
    unique case (op_q)
      OP_RB_REP: expect_word = repair_q;
      OP_RB_BODY: expect_word = body;
      OP_RB_HDR: expect_word = header_q;
      default: expect_word = '0;
    endcase
  end

  assign ack_differs = ack_err_q || (ack_data_q != expect_word);

  always_comb begin
    launch    = 1'b0;
    launch_op = OP_PRE_HDR;
    if (state_q == ST_PAIR) begin
      launch = !pair_full;
    end else if (state_q == ST_CHECK) begin
      launch = 1'b1;
      unique case (op_q)
        OP_PRE_HDR: launch_op = OP_PRE_REP;
        OP_PRE_REP: begin
          launch    = !(pass_q || ack_differs);
          launch_op = OP_PG_REP;
        end
        OP_PG_REP: launch_op = ack_err_q ? OP_PG_VOID : OP_PG_BODY;
        OP_PG_BODY: launch_op = ack_err_q ? OP_PG_VOID : OP_RB_REP;
        OP_RB_REP: launch_op = ack_differs ? OP_PG_VOID : OP_RB_BODY;
        OP_RB_BODY: launch_op = ack_differs ? OP_PG_VOID : OP_PG_MARK;
        OP_PG_MARK: launch_op = ack_err_q ? OP_PG_VOID : OP_RB_HDR;
        OP_RB_HDR: begin
          launch    = ack_differs;
          launch_op = OP_PG_VOID;
        end
        default: launch = 1'b0;
      endcase
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_CLEAR;
      cmd_q        <= CMD_NONE;
      ready_q      <= 1'b0;
      clear_idx_q  <= '0;
      load_idx_q   <= '0;
      walk_idx_q   <= '0;
      walk_eng_q   <= '0;
      walk_macro_q <= '0;
      fuse_next_q  <= '0;
      op_q         <= OP_PRE_HDR;
      retry_q      <= 1'b0;
      written_q    <= 1'b0;
      abort_q      <= 1'b0;
      pass_q       <= 1'b0;
      repair_q     <= '0;
      header_q     <= '0;
      prog_done_q  <= 1'b0;
      prog_fail_q  <= 1'b0;
      fuse_full_q  <= 1'b0;
      parity_err_q <= 1'b0;
    end else begin
      prog_done_q  <= 1'b0;
      prog_fail_q  <= 1'b0;
      fuse_full_q  <= 1'b0;
      parity_err_q <= 1'b0;

      if (abort_i && cmd_q == CMD_PROGRAM) begin
        abort_q <= 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (reload_i) begin
            state_q     <= ST_CLEAR;
            cmd_q       <= CMD_RELOAD;
            ready_q     <= 1'b0;
            clear_idx_q <= '0;
            load_idx_q  <= '0;
          end else if (prog_i) begin
            cmd_q        <= CMD_PROGRAM;
            abort_q      <= 1'b0;
            retry_q      <= 1'b0;
            written_q    <= 1'b0;
            walk_idx_q   <= '0;
            walk_eng_q   <= '0;
            walk_macro_q <= '0;
            state_q      <= (dirty_i == '0) ? ST_END : ST_FIND;
          end
        end

        ST_CLEAR: begin
          if (st_gnt) begin
            clear_idx_q <= clear_idx_q + 1'b1;
          end
          if (32'(clear_idx_q) == NWORD) begin
            state_q <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (load_issue) begin
            load_idx_q <= load_idx_q + 1'b1;
          end
          if (load_drained) begin
            state_q <= ST_LOAD_END;
          end
        end

        ST_LOAD_END: begin
          state_q     <= ST_IDLE;
          cmd_q       <= CMD_NONE;
          ready_q     <= 1'b1;
          fuse_next_q <= load_next_q;
        end

        // walk to the next dirty word in store order; an abort before the first record
        // waits for its end
        ST_FIND: begin
          if (32'(walk_idx_q) == NWORD || (abort_q && written_q)) begin
            state_q <= ST_END;
          end else if (dirty_pad[walk_idx_q]) begin
            state_q <= ST_WORD;
          end else begin
            walk_idx_q <= walk_idx_q + 1'b1;
            if (32'(walk_macro_q) == MACROS - 1) begin
              walk_macro_q <= '0;
              walk_eng_q   <= walk_eng_q + 1'b1;
            end else begin
              walk_macro_q <= walk_macro_q + 1'b1;
            end
          end
        end

        // a store word with a parity error is never fused; it stays dirty and the walk goes on
        ST_WORD: begin
          if (store_rsp_i.valid) begin
            repair_q <= store_rsp_i.rdata;
            if (store_rsp_i.perr) begin
              parity_err_q <= 1'b1;
              walk_idx_q   <= walk_idx_q + 1'b1;
              if (32'(walk_macro_q) == MACROS - 1) begin
                walk_macro_q <= '0;
                walk_eng_q   <= walk_eng_q + 1'b1;
              end else begin
                walk_macro_q <= walk_macro_q + 1'b1;
              end
              state_q <= ST_FIND;
            end else begin
              state_q <= ST_HEADER;
            end
          end
        end

        ST_HEADER: begin
          header_q <= record_header(walk_eng_q, walk_macro_q, repair_q);
          state_q  <= ST_PAIR;
        end

        ST_PAIR: begin
          if (pair_full) begin
            fuse_full_q <= 1'b1;
            state_q     <= ST_END;
          end else begin
            state_q <= ST_OP;
          end
        end

        ST_OP: begin
          if (rd_ack || pg_ack) begin
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (op_q == OP_PRE_HDR) begin
            pass_q <= ack_err_q || (ack_data_q != '0);
          end
          if (launch) begin
            state_q <= ST_OP;
          end else if (op_q == OP_PRE_REP) begin
            fuse_next_q <= fuse_next_q + FUSE_NEXT_W'(2);
            state_q     <= ST_PAIR;
          end else if (op_q == OP_RB_HDR) begin
            state_q <= ST_CLEAN;
          end else if (op_q == OP_PG_VOID) begin
            fuse_next_q <= fuse_next_q + FUSE_NEXT_W'(2);
            if (retry_q) begin
              prog_fail_q <= 1'b1;
              state_q     <= ST_END;
            end else begin
              retry_q <= 1'b1;
              state_q <= ST_PAIR;
            end
          end
        end

        ST_CLEAN: begin
          if (store_rsp_i.valid) begin
            fuse_next_q <= fuse_next_q + FUSE_NEXT_W'(2);
            retry_q     <= 1'b0;
            written_q   <= 1'b1;
            walk_idx_q  <= walk_idx_q + 1'b1;
            if (32'(walk_macro_q) == MACROS - 1) begin
              walk_macro_q <= '0;
              walk_eng_q   <= walk_eng_q + 1'b1;
            end else begin
              walk_macro_q <= walk_macro_q + 1'b1;
            end
            state_q <= abort_q ? ST_END : ST_FIND;
          end
        end

        ST_END: begin
          state_q     <= ST_IDLE;
          cmd_q       <= CMD_NONE;
          abort_q     <= 1'b0;
          prog_done_q <= 1'b1;
        end

        default: state_q <= ST_IDLE;
      endcase

      if (launch) begin
        op_q <= launch_op;
      end
    end
  end

  // fuse requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_q    <= 1'b0;
      pg_req_q    <= 1'b0;
      fuse_addr_q <= '0;
      pg_data_q   <= '0;
      ack_data_q  <= '0;
      ack_err_q   <= 1'b0;
    end else begin
      if (rd_ack) begin
        rd_req_q <= 1'b0;
      end
      if (pg_ack) begin
        pg_req_q <= 1'b0;
      end
      if (rd_ack || pg_ack) begin
        ack_data_q <= fuse_rd_data_i;
        ack_err_q  <= rd_ack ? fuse_rd_err_i : fuse_pg_err_i;
      end

      if (load_issue) begin
        rd_req_q    <= 1'b1;
        fuse_addr_q <= load_idx_q[FUSE_ADDR_W-1:0];
      end else if (launch) begin
        fuse_addr_q <= fuse_next_q[FUSE_ADDR_W-1:0];
        unique case (launch_op)
          OP_PRE_HDR, OP_RB_BODY, OP_RB_HDR: rd_req_q <= 1'b1;
          OP_PRE_REP, OP_RB_REP: begin
            rd_req_q       <= 1'b1;
            fuse_addr_q[0] <= 1'b1;
          end
          OP_PG_REP: begin
            pg_req_q       <= 1'b1;
            fuse_addr_q[0] <= 1'b1;
            pg_data_q      <= repair_q;
          end
          OP_PG_BODY: begin
            pg_req_q  <= 1'b1;
            pg_data_q <= body;
          end
          OP_PG_MARK: begin
            pg_req_q  <= 1'b1;
            pg_data_q <= HDR_MARKER;
          end
          default: begin
            pg_req_q  <= 1'b1;
            pg_data_q <= HDR_VOID;
          end
        endcase
      end
    end
  end

  assign fuse_rd_req_o  = rd_req_q;
  assign fuse_pg_req_o  = pg_req_q;
  assign fuse_rd_addr_o = fuse_addr_q;
  assign fuse_pg_addr_o = fuse_addr_q;
  assign fuse_pg_data_o = pg_data_q;

  // load pipeline: words in, a cycle for the checks of each pair, then a cycle to take it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q       <= '0;
      hdr_err_q   <= 1'b0;
      rep_q       <= '0;
      rep_err_q   <= 1'b0;
      pair_q      <= '0;
      chk_q       <= 1'b0;
      rec_q       <= 1'b0;
      blank_q     <= 1'b0;
      void_q      <= 1'b0;
      fields_ok_q <= 1'b0;
      crc_ok_q    <= 1'b0;
      rec_pair_q  <= '0;
      rec_addr_q  <= '0;
      rec_data_q  <= '0;
      load_next_q <= '0;
      err_cnt_q   <= '0;
    end else begin
      chk_q <= 1'b0;
      rec_q <= chk_q;
      if (state_q == ST_CLEAR) begin
        load_next_q <= '0;
        err_cnt_q   <= '0;
      end
      if (rd_ack && state_q == ST_LOAD) begin
        if (!fuse_addr_q[0]) begin
          hdr_q     <= fuse_rd_data_i;
          hdr_err_q <= fuse_rd_err_i;
        end else begin
          rep_q     <= fuse_rd_data_i;
          rep_err_q <= fuse_rd_err_i;
          pair_q    <= fuse_addr_q;
          chk_q     <= 1'b1;
        end
      end
      if (chk_q) begin
        blank_q <= pair_blank;
        void_q <= pair_void;
        fields_ok_q <= pair_fields;
        crc_ok_q <= pair_crc;
        rec_pair_q <= pair_q;
        rec_addr_q  <= STORE_ADDR_W'(32'(hdr_q[HDR_ENG_LSB+:ENG_IDX_W]) * MACROS +
                                     32'(hdr_q[HDR_MACRO_LSB+:MACRO_IDX_W]));
        rec_data_q <= rep_q;
      end
      if (rec_q) begin
        if (!blank_q) begin
          load_next_q <= FUSE_NEXT_W'(rec_pair_q) + 1'b1;
        end
        if (!blank_q && !void_q && !pair_valid && err_cnt_q != LOAD_ERR_MAX) begin
          err_cnt_q <= err_cnt_q + 1'b1;
        end
      end
    end
  end

  // store accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_req_q <= '0;
    end else begin
      if (st_gnt) begin
        st_req_q.valid <= 1'b0;
      end
      unique case (state_q)
        ST_IDLE: begin
          if (reload_i) begin
            st_req_q           <= '0;
            st_req_q.valid     <= 1'b1;
            st_req_q.write     <= 1'b1;
            st_req_q.clr_dirty <= 1'b1;
            st_req_q.clr_held  <= 1'b1;
          end
        end
        ST_CLEAR: begin
          st_req_q.valid     <= (32'(clear_idx_q) != NWORD);
          st_req_q.write     <= 1'b1;
          st_req_q.clr_dirty <= 1'b1;
          st_req_q.clr_held  <= 1'b1;
          st_req_q.wdata     <= '0;
          if (st_gnt) begin
            st_req_q.valid <= (32'(clear_idx_q) != NWORD - 1);
            st_req_q.addr  <= st_req_q.addr + 1'b1;
          end
        end
        ST_LOAD: begin
          if (rec_q && pair_valid) begin
            st_req_q       <= '0;
            st_req_q.valid <= 1'b1;
            st_req_q.write <= 1'b1;
            st_req_q.addr  <= rec_addr_q;
            st_req_q.wdata <= rec_data_q;
          end
        end
        ST_FIND: begin
          if (32'(walk_idx_q) != NWORD && !(abort_q && written_q) && dirty_pad[walk_idx_q]) begin
            st_req_q       <= '0;
            st_req_q.valid <= 1'b1;
            st_req_q.addr  <= STORE_ADDR_W'(walk_idx_q);
          end
        end
        ST_CHECK: begin
          if (op_q == OP_RB_HDR && !ack_differs) begin
            st_req_q           <= '0;
            st_req_q.valid     <= 1'b1;
            st_req_q.clr_dirty <= 1'b1;
            st_req_q.addr      <= STORE_ADDR_W'(walk_idx_q);
          end
        end
        default: ;
      endcase
    end
  end

  assign store_req_o    = st_req_q;

  // status
  assign ready_o        = ready_q;
  assign loading_o      = (state_q == ST_CLEAR) || (state_q == ST_LOAD) || (state_q == ST_LOAD_END);
  assign busy_o         = (cmd_q != CMD_NONE);
  assign cmd_o          = cmd_q;
  assign fuse_next_o    = fuse_next_q;
  assign load_err_cnt_o = err_cnt_q;
  // the load's events come in its last cycle, so that the registered events rise with ready_o
  assign load_done_o    = state_q == ST_LOAD_END;
  assign load_err_o     = load_done_o && err_cnt_q != '0;
  assign prog_done_o    = prog_done_q;
  assign prog_fail_o    = prog_fail_q;
  assign fuse_full_o    = fuse_full_q;
  assign parity_err_o   = parity_err_q;

`ifndef SYNTHESIS
  // read-backs passed in this attempt
  logic rb_rep_ok_q;
  logic rb_body_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_rep_ok_q  <= 1'b0;
      rb_body_ok_q <= 1'b0;
    end else if (launch && launch_op == OP_PRE_HDR) begin
      rb_rep_ok_q  <= 1'b0;
      rb_body_ok_q <= 1'b0;
    end else if (state_q == ST_CHECK && !ack_differs) begin
      if (op_q == OP_RB_REP) begin
        rb_rep_ok_q <= 1'b1;
      end
      if (op_q == OP_RB_BODY) begin
        rb_body_ok_q <= 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // fuse port protocol
  assert property (!(fuse_rd_req_o && fuse_pg_req_o));
  assert property (fuse_rd_req_o && !fuse_rd_ack_i |=> fuse_rd_req_o && $stable(fuse_rd_addr_o));
  assert property (fuse_pg_req_o && !fuse_pg_ack_i |=> fuse_pg_req_o && $stable(
      fuse_pg_addr_o
  ) && $stable(
      fuse_pg_data_o
  ));
  assert property (fuse_rd_req_o && fuse_rd_ack_i |=> !fuse_rd_req_o || fuse_rd_addr_o != $past(
      fuse_rd_addr_o
  ));
  assert property (fuse_pg_req_o && fuse_pg_ack_i |=> !fuse_pg_req_o);
  assert property (store_req_o.valid && !store_gnt_i |=> store_req_o.valid && $stable(store_req_o));

  // program writes only inside its target pair, and the marker after both read-backs
  assert property (fuse_pg_req_o |-> cmd_q == CMD_PROGRAM && !pair_full &&
                   fuse_pg_addr_o[FUSE_ADDR_W-1:1] == fuse_next_q[FUSE_ADDR_W-1:1]);
  assert property (fuse_pg_req_o && fuse_pg_data_o == HDR_MARKER |-> rb_rep_ok_q && rb_body_ok_q &&
                   !fuse_pg_addr_o[0]);
  assert property (fuse_pg_req_o && fuse_pg_addr_o[0] |-> fuse_pg_data_o == repair_q);

  // the store is not served while it loads, and a command only starts when idle
  assert property (loading_o |-> !ready_o);
  assert property (prog_i || reload_i |-> state_q == ST_IDLE);
  assert property (fuse_next_q[0] == 1'b0 && 32'(fuse_next_q) <= FUSE_WORDS);
`endif

endmodule
