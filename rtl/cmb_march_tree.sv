module cmb_march_tree #(
    parameter int unsigned NM    = 24,
    parameter int unsigned GROUP = 4
) (
    input  logic                      clk_i,
    // disable iff in the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cmb_pkg::cmb_op_t          op_i,
    input  logic             [NM-1:0] mask_i,
    output cmb_pkg::cmb_op_t [NM-1:0] op_o
);

  localparam int unsigned NG = (NM + GROUP - 1) / GROUP;
  localparam int unsigned PAYLOAD_W = $bits(cmb_pkg::cmb_op_t) - 1;

  typedef logic [PAYLOAD_W-1:0] payload_t;

  // valid is the top bit of cmb_op_t and is the only reset bit of the tree
  payload_t          op_payload;
  logic     [NG-1:0] group_valid_q;
  payload_t [NG-1:0] group_payload_q;
  logic     [NM-1:0] macro_valid_q;
  payload_t [NM-1:0] macro_payload_q;

  assign op_payload = op_i[PAYLOAD_W-1:0];

  // group stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
    end else begin
      group_valid_q <= {NG{op_i.valid}};
    end
  end

  always_ff @(posedge clk_i) begin
    group_payload_q <= {NG{op_payload}};
  end

  // macro stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_valid_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        macro_valid_q[m] <= group_valid_q[m/GROUP] & mask_i[m];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < NM; m++) begin
      macro_payload_q[m] <= group_payload_q[m/GROUP];
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      op_o[m] = {macro_valid_q[m], macro_payload_q[m]};
    end
  end

`ifndef SYNTHESIS
  // an op reaches every macro of the mask two cycles after it enters
  for (genvar m = 0; m < NM; m++) begin : g_check
    a_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |-> ##2 op_o[m].valid == mask_i[m])
    else $error("op lost in the distribution tree");
    a_masked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) op_o[m].valid |-> mask_i[m])
    else $error("op sent to a macro outside the mask");
    a_lockstep :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_o[m].valid |-> op_o[m][PAYLOAD_W-1:0] == $past(
        op_payload, 2
    ))
    else $error("op payload not aligned");
  end
`endif

endmodule
