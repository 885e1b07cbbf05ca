module cmb_lbist_prpg
  import cmb_lbist_pkg::*;
  import cmb_lbist_taps_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              load_i,  // take the seed, start of the load
    input logic [PRPG_W-1:0] seed_i,
    input logic              step_i,  // the next cycle is a strobe

    output logic [NC-1:0] scan_in_o
);

  if (CFG.prpg_w != PRPG_W || CFG.prpg_poly != PS_POLY) begin : g_poly_check
    $error("cmb_lbist_prpg: the phase shifter taps were generated for another polynomial");
  end

  if (NC < 1 || NC > MAX_NC) begin : g_chains_check
    $error("cmb_lbist_prpg: num_chains must be 1 to 64");
  end

  // lfsr, internal xor
  logic [PRPG_W-1:0] state_q;
  logic [PRPG_W-1:0] state_next;

  assign state_next = {state_q[PRPG_W-2:0], 1'b0} ^ (state_q[PRPG_W-1] ? CFG.prpg_poly : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (load_i) begin
      state_q <= seed_i;
    end else if (step_i) begin
      state_q <= state_next;
    end
  end

  // phase shifter
  // The state steps at the edge that registers the strobe decision, so the
  // scan-in register always takes the shifter output of the state before that
  // step and back-to-back strobes each see their own state.
  logic [NC-1:0] scan_in_d;
  logic [NC-1:0] scan_in_q;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      scan_in_d[c] = ^(state_q & PS_TAPS[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_in_q <= '0;
    end else begin
      scan_in_q <= scan_in_d;
    end
  end

  assign scan_in_o = scan_in_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_step_nonzero :
  assert property (step_i && !load_i |-> state_q != '0)
  else $error("prpg stepped from state zero");

  a_load_nonzero :
  assert property (load_i |-> seed_i != '0)
  else $error("prpg loaded with a zero seed");

  a_load_step :
  assert property (load_i |-> !step_i)
  else $error("prpg load and step in one cycle");
`endif

endmodule
