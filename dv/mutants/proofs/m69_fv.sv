// Row m69 lets the register file clear its pending command on PROG_DONE or LOAD_DONE only
// when both events meet. A shadow of cmd_pend_q and pend_cmd_q follows the mutated rule from
// the design's own state and must equal the real registers in every cycle. It does because
// PROG_DONE never comes while a command is pending, and a load that ends with a command
// pending is a RELOAD, whose busy term already clears it. The checker is bound into the hub
// of the repair-side proofs (hub_fv) and inherits their environment: small configuration,
// APB and fuse array requesters that keep their protocols, and a store RAM that answers any
// word. The proof script cuts the bridge's request free, so TAP-side accesses of any timing
// are covered although the environment holds the TAP in reset.
module m69_fv
  import cmb_hub_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             cmd_start,
    input logic [     31:0] wdata,
    input logic             pulse,
    input logic             cmd_pend_q,
    input cmb_hub_cmd_e     pend_cmd_q,
    input cmb_hub_regs_in_t regs_i,
    input logic [      3:0] fuse_state,
    input cmb_hub_cmd_e     fuse_cmd,
    input logic             fuse_ready,
    input logic             fuse_loading
);

  // codes of the fuse controller's states
  localparam logic [3:0] FUSE_IDLE = 4'd0;
  localparam logic [3:0] FUSE_FIND = 4'd4;
  localparam logic [3:0] FUSE_END = 4'd11;

  // pending command under the mutated clear rule
  logic         shadow_pend_d;
  cmb_hub_cmd_e shadow_cmd_d;
  logic         shadow_pend_q;
  cmb_hub_cmd_e shadow_cmd_q;

  always_comb begin
    shadow_pend_d = cmd_pend_q;
    shadow_cmd_d  = pend_cmd_q;
    if (cmd_start) begin
      shadow_pend_d = 1'b1;
      if (wdata[0]) shadow_cmd_d = CMD_COLLECT;
      else if (wdata[1]) shadow_cmd_d = CMD_PROGRAM;
      else shadow_cmd_d = CMD_RELOAD;
    end else if (!pulse && (regs_i.collect_busy || regs_i.fuse_busy || regs_i.collect_done ||
                            (regs_i.prog_done && regs_i.load_done))) begin
      shadow_pend_d = 1'b0;
      shadow_cmd_d  = CMD_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_pend_q <= 1'b0;
      shadow_cmd_q  <= CMD_NONE;
    end else begin
      shadow_pend_q <= shadow_pend_d;
      shadow_cmd_q  <= shadow_cmd_d;
    end
  end

  always_comb begin
    // fuse controller state
    lemma_state_valid : assert (fuse_state <= FUSE_END);
    lemma_ready_outside_load : assert (fuse_loading == !fuse_ready);
    lemma_program_states : assert ((fuse_state >= FUSE_FIND) == (fuse_cmd == CMD_PROGRAM));
    lemma_idle_no_cmd : assert (fuse_state != FUSE_IDLE || fuse_cmd == CMD_NONE);

    // command pulses and the pending command
    lemma_pulse_pending : assert (!pulse || cmd_pend_q);
    lemma_pulse_idle : assert (!pulse || fuse_state == FUSE_IDLE);
    lemma_none_when_clear : assert (cmd_pend_q || pend_cmd_q == CMD_NONE);
    lemma_prog_done_clear : assert (!regs_i.prog_done || !cmd_pend_q);
    lemma_load_pending_busy : assert (!(fuse_loading && cmd_pend_q) || fuse_cmd != CMD_NONE);

    // mutated registers
    m69_same : assert (shadow_pend_q == cmd_pend_q && shadow_cmd_q == pend_cmd_q);
  end

endmodule

bind cmb_hub_top m69_fv u_m69 (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cmd_start   (u_regs.cmd_start),
    .wdata       (u_regs.acc_wdata),
    .pulse       (u_regs.collect_q || u_regs.prog_q || u_regs.reload_q),
    .cmd_pend_q  (u_regs.cmd_pend_q),
    .pend_cmd_q  (u_regs.pend_cmd_q),
    .regs_i      (regs_in),
    .fuse_state  (u_fuse.state_q),
    .fuse_cmd    (u_fuse.cmd_q),
    .fuse_ready  (u_fuse.ready_q),
    .fuse_loading(u_fuse.loading_o)
);
