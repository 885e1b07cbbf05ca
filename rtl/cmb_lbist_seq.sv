module cmb_lbist_seq
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned FREE_W = $clog2(CFG.fifo_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // run control
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_lbist_seq_cmd_t cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               abort_i,
    output logic               end_o,
    output logic               aborted_o,

    // segment under test
    output logic [NSEG-1:0] seg_se_o,
    output logic [NSEG-1:0] seg_clk_en_o,

    // pattern source
    output logic prpg_step_o,  // the next cycle is a strobe

    // response side, strobe of this cycle
    output logic             strobe_unload_o,
    output logic             strobe_dump_o,
    output logic             strobe_last_o,
    output logic [LEN_W-1:0] strobe_index_o,

    // free dump fifo entries
    input logic [FREE_W-1:0] dump_free_i
);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SHIFT_GAP,
    PH_SHIFT,
    PH_CAPTURE_GAP,
    PH_CAPTURE
  } phase_e;

  phase_e                 phase_q;
  phase_e                 phase_d;

  // settings of the test, taken with the command
  logic   [SEG_IDX_W-1:0] seg_q;
  logic   [    LEN_W-1:0] len_last_q;
  logic   [    DIV_W-1:0] div_last_q;
  logic   [    GAP_W-1:0] gap_q;
  logic                   loc_q;
  logic                   dump_q;

  logic                   start;

  assign start = cmd_i.valid && phase_q == PH_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q <= '0;
      len_last_q <= '0;
      div_last_q <= '0;
      gap_q <= '0;
      loc_q <= 1'b0;
      dump_q <= 1'b0;
    end else if (start) begin
      seg_q <= cmd_i.seg;
      len_last_q <= cmd_i.len - LEN_W'(1);
      div_last_q <= cmd_i.div - DIV_W'(1);
      gap_q <= cmd_i.gap;
      loc_q <= cmd_i.loc;
      dump_q <= cmd_i.dump;
    end
  end

  // position in the test
  logic [GAP_W-1:0] wait_q;  // cycles left in a gap, or capture pulses left
  logic [GAP_W-1:0] wait_d;
  logic [DIV_W-1:0] div_q;  // cycle in the group of D
  logic [DIV_W-1:0] div_d;
  logic [LEN_W-1:0] index_q;  // strobe of the shift
  logic [LEN_W-1:0] index_d;
  logic [PAT_W-1:0] patterns_q;  // capture windows still to come
  logic [PAT_W-1:0] patterns_d;
  logic unload_q;
  logic unload_d;
  logic final_q;  // the shift unloads pattern P
  logic final_d;
  logic strobe_q;
  logic stall_q;
  logic end_d;
  logic aborted_d;

  logic stop;
  logic shift_done;

  assign stop = abort_i && (strobe_q || stall_q);
  assign shift_done = strobe_q && index_q == len_last_q;

  always_comb begin
    phase_d = phase_q;
    wait_d = wait_q;
    div_d = div_q;
    index_d = index_q;
    patterns_d = patterns_q;
    unload_d = unload_q;
    final_d = final_q;
    end_d = 1'b0;
    aborted_d = 1'b0;

    unique case (phase_q)
      PH_IDLE: begin
        if (cmd_i.valid) begin
          phase_d = PH_SHIFT_GAP;
          wait_d = cmd_i.gap;
          patterns_d = cmd_i.patterns;
          unload_d = 1'b0;
          final_d = 1'b0;
        end
      end

      PH_SHIFT_GAP: begin
        if (wait_q == GAP_W'(1)) begin
          phase_d = PH_SHIFT;
          div_d   = '0;
          index_d = '0;
        end else begin
          wait_d = wait_q - GAP_W'(1);
        end
      end

      PH_SHIFT: begin
        if (stop) begin
          phase_d = PH_IDLE;
          end_d = 1'b1;
          aborted_d = 1'b1;
        end else if (shift_done && patterns_q == '0) begin
          phase_d = PH_IDLE;
          end_d   = 1'b1;
        end else if (shift_done) begin
          phase_d = PH_CAPTURE_GAP;
          wait_d = gap_q;
          patterns_d = patterns_q - PAT_W'(1);
          unload_d = 1'b1;
          final_d = patterns_q == PAT_W'(1);
        end else if (strobe_q) begin
          div_d   = '0;
          index_d = index_q + LEN_W'(1);
        end else if (div_q != div_last_q) begin
          div_d = div_q + DIV_W'(1);
        end
      end

      PH_CAPTURE_GAP: begin
        if (wait_q == GAP_W'(1)) begin
          phase_d = PH_CAPTURE;
          wait_d  = loc_q ? GAP_W'(2) : GAP_W'(1);
        end else begin
          wait_d = wait_q - GAP_W'(1);
        end
      end

      PH_CAPTURE: begin
        if (wait_q == GAP_W'(1)) begin
          phase_d = PH_SHIFT_GAP;
          wait_d  = gap_q;
        end else begin
          wait_d = wait_q - GAP_W'(1);
        end
      end

    endcase
  end

  // strobe decision, one cycle ahead
  // In the dump unload a strobe is held back while its slice and the ones in
  // flight could overfill the fifo. The free count lags the writes by a cycle,
  // so the strobe of this cycle and the slice written this cycle count as used.
  logic       dump_strobe;
  logic       dump_push_q;
  logic [1:0] in_flight;
  logic       group_end_d;
  logic       stall_d;
  logic       strobe_d;
  logic       se_d;
  logic       clk_en_d;

  assign dump_strobe = strobe_q && final_q && dump_q;
  assign in_flight = {1'b0, dump_strobe} + {1'b0, dump_push_q};
  assign group_end_d = phase_d == PH_SHIFT && div_d == div_last_q;
  assign stall_d = group_end_d && final_d && dump_q && dump_free_i <= FREE_W'(in_flight);
  assign strobe_d = group_end_d && !stall_d;
  assign se_d = phase_d == PH_SHIFT_GAP || phase_d == PH_SHIFT;
  assign clk_en_d = strobe_d || phase_d == PH_CAPTURE;

  logic [SEG_IDX_W-1:0] seg_d;

  assign seg_d = start ? cmd_i.seg : seg_q;

  logic [NSEG-1:0] seg_se_q;
  logic [NSEG-1:0] seg_clk_en_q;
  logic            end_q;
  logic            aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      wait_q <= '0;
      div_q <= '0;
      index_q <= '0;
      patterns_q <= '0;
      unload_q <= 1'b0;
      final_q <= 1'b0;
      strobe_q <= 1'b0;
      stall_q <= 1'b0;
      dump_push_q <= 1'b0;
      seg_se_q <= '0;
      seg_clk_en_q <= '0;
      end_q <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      wait_q <= wait_d;
      div_q <= div_d;
      index_q <= index_d;
      patterns_q <= patterns_d;
      unload_q <= unload_d;
      final_q <= final_d;
      strobe_q <= strobe_d;
      stall_q <= stall_d;
      dump_push_q <= dump_strobe;
      for (int s = 0; s < NSEG; s++) begin
        seg_se_q[s] <= se_d && seg_d == SEG_IDX_W'(s);
        seg_clk_en_q[s] <= clk_en_d && seg_d == SEG_IDX_W'(s);
      end
      end_q <= end_d;
      aborted_q <= aborted_d;
    end
  end

  assign seg_se_o = seg_se_q;
  assign seg_clk_en_o = seg_clk_en_q;
  assign end_o = end_q;
  assign aborted_o = aborted_q;
  assign prpg_step_o = strobe_d;
  assign strobe_unload_o = strobe_q && unload_q;
  assign strobe_dump_o = dump_strobe;
  assign strobe_last_o = shift_done && final_q;
  assign strobe_index_o = index_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_cmd_idle :
  assert property (cmd_i.valid |-> phase_q == PH_IDLE)
  else $error("test command while a test runs");

  a_cmd_legal :
  assert property (cmd_i.valid |->
      cmd_i.len != '0 && cmd_i.patterns != '0 && cmd_i.gap != '0 && div_legal(
      cmd_i.div
  ) && int'(cmd_i.seg) < NSEG)
  else $error("illegal test command");

  a_one_segment :
  assert property ($onehot0(seg_se_q) && $onehot0(seg_clk_en_q))
  else $error("more than one segment under test");

  a_clk_en_segment :
  assert property (((seg_clk_en_q | seg_se_q) & ~(NSEG'(1) << seg_q)) == '0)
  else $error("segment output outside the segment under test");

  a_se_first :
  assert property (cmd_i.valid |=> seg_se_q != '0)
  else $error("scan enable did not rise after the command");

  a_end_pulse :
  assert property (end_q |-> seg_se_q == '0 && $past(seg_se_q != '0) ##1 !end_q)
  else $error("end is not one cycle at the fall of scan enable");

  a_stall_dump :
  assert property (stall_q |-> final_q && dump_q && phase_q == PH_SHIFT && seg_se_q != '0)
  else $error("strobe held back outside the dump unload");

  a_strobe_shift :
  assert property (strobe_q |-> phase_q == PH_SHIFT && seg_se_q != '0 && seg_clk_en_q != '0)
  else $error("strobe outside the shift");
`endif

endmodule
