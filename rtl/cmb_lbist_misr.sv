module cmb_lbist_misr
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains,
    localparam int unsigned MISR_W = CFG.misr_w
) (
    input logic clk_i,
    input logic rst_ni,

    // test command, taken while valid
    // verilator lint_off UNUSEDSIGNAL
    input cmb_lbist_seq_cmd_t cmd_i,
    // verilator lint_on UNUSEDSIGNAL

    // segment scan outputs
    input logic [NSEG-1:0][NC-1:0] scan_out_i,

    // strobe of this cycle, from the sequencer
    input logic             strobe_unload_i,  // compacted
    input logic             strobe_dump_i,    // also written to the dump fifo
    input logic             strobe_last_i,    // last strobe of the test
    input logic [LEN_W-1:0] strobe_index_i,

    // masked slice to the dump fifo
    output logic             dump_push_o,
    output logic [LEN_W-1:0] dump_index_o,
    output logic [   NC-1:0] dump_slice_o,

    // final signature
    output logic                 sig_valid_o,
    output logic [MAX_SIG_W-1:0] signature_o,
    output logic                 sig_match_o
);

  if (MISR_W < 32 || MISR_W > MAX_SIG_W) begin : g_width_check
    $error("cmb_lbist_misr: misr_w must be 32 to 64");
  end

  if (NC > 2 * MISR_W) begin : g_fold_check
    $error("cmb_lbist_misr: more than two chains fold onto one misr bit");
  end

  // settings of the test
  logic [SEG_IDX_W-1:0] seg_q;
  logic [NC-1:0] mask_q;
  logic [MISR_W-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q <= '0;
      mask_q <= '0;
      expected_q <= '0;
    end else if (cmd_i.valid) begin
      seg_q <= cmd_i.seg;
      mask_q <= cmd_i.mask[NC-1:0];
      expected_q <= cmd_i.signature[MISR_W-1:0];
    end
  end

  // scan-out register, sampled at the strobe edge
  // The select reads a copy padded with zeros to every segment number, so that
  // no index passes the end of the port and equivalence sees no x.
  localparam int unsigned SEG_SLOTS = 2 ** SEG_IDX_W;

  logic [SEG_SLOTS-1:0][NC-1:0] scan_out_all;

  assign scan_out_all = (SEG_SLOTS * NC)'(scan_out_i);

  logic [NC-1:0] slice_q;
  logic take_q;
  logic push_q;
  logic last_q;
  logic [LEN_W-1:0] index_q;

  always_ff @(posedge clk_i) begin
    if (strobe_unload_i) begin
      slice_q <= scan_out_all[seg_q];
      index_q <= strobe_index_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      push_q <= 1'b0;
      last_q <= 1'b0;
    end else begin
      take_q <= strobe_unload_i;
      push_q <= strobe_dump_i;
      last_q <= strobe_last_i;
    end
  end

  // mask and fold
  logic [NC-1:0] unmasked;
  logic [2*MISR_W-1:0] wide;
  logic [MISR_W-1:0] folded;

  assign unmasked = slice_q & ~mask_q;
  assign wide = (2 * MISR_W)'(unmasked);
  assign folded = wide[MISR_W-1:0] ^ wide[2*MISR_W-1:MISR_W];

  // signature register
  logic [MISR_W-1:0] misr_q;
  logic [MISR_W-1:0] misr_next;

  assign misr_next = {misr_q[MISR_W-2:0], 1'b0} ^
      (misr_q[MISR_W-1] ? CFG.misr_poly[MISR_W-1:0] : '0) ^ folded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (cmd_i.valid) begin
      misr_q <= '0;
    end else if (take_q) begin
      misr_q <= misr_next;
    end
  end

  // registered compare, two cycles after the last word
  logic done_q;
  logic sig_valid_q;
  logic match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      sig_valid_q <= 1'b0;
      match_q <= 1'b0;
    end else begin
      done_q <= take_q && last_q && !cmd_i.valid;
      sig_valid_q <= done_q && !cmd_i.valid;
      match_q <= misr_q == expected_q;
    end
  end

  assign dump_push_o  = push_q;
  assign dump_index_o = index_q;
  assign dump_slice_o = unmasked;
  assign sig_valid_o  = sig_valid_q;
  assign signature_o  = MAX_SIG_W'(misr_q);
  assign sig_match_o  = match_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_push_take :
  assert property (push_q |-> take_q)
  else $error("dump slice that is not compacted");

  a_last_take :
  assert property (last_q |-> take_q)
  else $error("last word flag without a word");

  a_cmd_quiet :
  assert property (cmd_i.valid |-> !take_q && !strobe_unload_i)
  else $error("test command while words are taken");

  a_sig_pulse :
  assert property (sig_valid_q |=> !sig_valid_q)
  else $error("signature valid for more than one cycle");
`endif

endmodule
