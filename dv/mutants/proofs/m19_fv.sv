// Row m19 loads the bridge's response register (eng_rsp_q) on eng_state_q == ENG_ACCESS ||
// bus_ack_i instead of &&. Its only reader is the TCK half at respond, which takes acc_err_q and
// rdata_q from it, so the shadow below (the row's load rule on the design's own signals) is
// checked against eng_rsp_q in every step in which respond is high. An acknowledge comes only
// while the request is valid, which is only in ENG_ACCESS, so both versions load the same word at
// the acknowledge and neither loads again before the next access, and respond needs that
// acknowledge.
//
// The checker is bound into the bridge harness (bridge_fv) with rst_ni pulses of any length at
// any engine edge (SHORT_RESET), and the harness's own assertions are proved with it. It inherits
// the harness's assumptions: TRST lasts at least three edges of both clocks with eight quiet edges
// before the next, no metastability, and a register file stand-in that acknowledges only a valid
// request, after at least one cycle, as cmb_regs does.
module m19_fv (
    input logic                  clk_i,
    input logic                  trst_ni,
    input logic [           1:0] eng_state,
    input logic                  bus_ack,
    input cmb_pkg::cmb_bus_rsp_t bus_rsp,
    input logic                  respond,
    input cmb_pkg::cmb_bus_rsp_t eng_rsp
);

  // ENG_ACCESS of the bridge's state type, which read_slang does not take by hierarchical name
  localparam logic [1:0] ENG_ACCESS = 2'd1;

  // mutated response register
  cmb_pkg::cmb_bus_rsp_t rsp_shadow;

  always_ff @(posedge clk_i) begin
    if (eng_state == ENG_ACCESS || bus_ack) rsp_shadow <= bus_rsp;
  end

  // every read
  always_comb begin
    if (trst_ni && respond) assert (rsp_shadow == eng_rsp);
  end

endmodule

bind bridge_fv m19_fv u_m19 (
    .clk_i    (clk_i),
    .trst_ni  (trst_ni),
    .eng_state(u_dut.eng_state_q),
    .bus_ack  (u_dut.bus_ack_i),
    .bus_rsp  (u_dut.bus_rsp_i),
    .respond  (u_dut.respond),
    .eng_rsp  (u_dut.eng_rsp_q)
);
