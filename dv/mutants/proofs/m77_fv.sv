// Row m77 turns the register file's load_active from (loading || !ready) into
// (loading && !ready). The fuse controller shows LOADING in its clear, load and load-end
// states and clears its ready flag exactly when it enters the clear state, after a reset or
// on a RELOAD, so LOADING equals !READY in every reachable state and both forms give the
// same value in every cycle. The checker is bound into the hub of the repair-side proofs
// (hub_fv) and inherits their environment: small configuration, APB and fuse array
// requesters that keep their protocols, and a store RAM that answers any word. The proof
// script cuts the bridge's request free, so TAP-side accesses of any timing are covered
// although the environment holds the TAP in reset.
module m77_fv (
    input logic       loading,
    input logic       ready,
    input logic [3:0] fuse_state,
    input logic       fuse_ready
);

  // codes of the fuse controller's states
  localparam logic [3:0] FUSE_CLEAR = 4'd1;
  localparam logic [3:0] FUSE_LOAD_END = 4'd3;
  localparam logic [3:0] FUSE_END = 4'd11;

  always_comb begin
    // fuse controller state
    lemma_state_valid : assert (fuse_state <= FUSE_END);
    lemma_ready_outside_load : assert ((fuse_state inside {[FUSE_CLEAR:FUSE_LOAD_END]}) ==
                                       !fuse_ready);

    // mutated term
    m77_same : assert ((loading || !ready) == (loading && !ready));
  end

endmodule

bind cmb_hub_top m77_fv u_m77 (
    .loading   (u_regs.regs_i.loading),
    .ready     (u_regs.regs_i.ready),
    .fuse_state(u_fuse.state_q),
    .fuse_ready(u_fuse.ready_q)
);
