module cmb_hub_rsync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             tck_i,
    input  logic             trst_ni,
    input  logic [WIDTH-1:0] ready_i,
    output logic [WIDTH-1:0] level_o,
    output logic [WIDTH-1:0] sampled_o
);

  logic [WIDTH-1:0] meta;
  logic [WIDTH-1:0] level;
  logic [WIDTH-1:0] sampled_d;
  logic [WIDTH-1:0] sampled_q;

  // two flops per bit on the falling edge, cleared at once by a low input
  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    logic meta_q;
    logic sync_q;

    always_ff @(negedge tck_i or negedge ready_i[i]) begin
      if (!ready_i[i]) begin
        meta_q <= 1'b0;
        sync_q <= 1'b0;
      end else begin
        meta_q <= 1'b1;
        sync_q <= meta_q;
      end
    end

    assign meta[i]  = meta_q;
    assign level[i] = sync_q;
  end

  // The link logic reads only this copy, which changes at falling edges alone. It rises with the
  // level and falls one edge after a low input, so every flop that acts on a loss sees it at the
  // same edge, which the asynchronous fall of the level cannot give. The input is gated in beside
  // the first flop, because a fall in the same instant as an edge clears that flop only after
  // the edge has sampled it and would reach the copy an edge late.
  assign sampled_d = meta & ready_i;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) sampled_q <= '0;
    else sampled_q <= sampled_d;
  end

  assign level_o   = level;
  assign sampled_o = sampled_q;

`ifndef SYNTHESIS
  // checks start one edge after trst_ni, which may fall and rise between edges
  logic check_q;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) check_q <= 1'b0;
    else check_q <= 1'b1;
  end

  // the copy is high wherever the level is
  assert property (@(negedge tck_i) disable iff (!trst_ni) check_q |-> (level & ~sampled_q) == '0);
`endif

endmodule
