module cmb_fault #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG),
    localparam int unsigned NS = cmb_pkg::NUM_STREAMS_MAX
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic [NM-1:0] unrepairable_i,
    // register writes
    input  logic          fence_set_we_i,
    input  logic [NS-1:0] fence_set_i,
    input  logic          fence_clr_we_i,
    input  logic [NS-1:0] fence_clr_i,
    input  logic          mce_clr_i,
    input  logic          mem_ready_i,
    // fences and errors
    output logic [NS-1:0] fence_o,
    output logic [NM-1:0] macro_fenced_o,
    output logic          mce_o,
    output logic [NS-1:0] job_retry_o,
    output logic          fence_evt_o
);

  import cmb_pkg::*;

  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NUM_STREAMS = num_streams(CFG);
  localparam logic [NS-1:0] STREAMS = NS'((1 << NUM_STREAMS) - 1);

  // streams the block fences
  logic [NS-1:0] hist_hit;
  logic          table_hit;
  logic [NS-1:0] block_set;

  always_comb begin
    hist_hit  = '0;
    table_hit = 1'b0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (m < NH) hist_hit[m/2] = hist_hit[m/2] | unrepairable_i[m];
      else table_hit = table_hit | unrepairable_i[m];
    end
    block_set = table_hit ? STREAMS : hist_hit;
  end

  // fence state
  logic [NS-1:0] sw_set;
  logic [NS-1:0] sw_clr;
  logic [NS-1:0] fence_q;
  logic          table_fence_q;
  logic          mce_q;
  logic [NS-1:0] job_retry_q;
  logic          fence_evt_q;

  assign sw_set = fence_set_we_i ? (fence_set_i & STREAMS) : '0;
  assign sw_clr = fence_clr_we_i ? (fence_clr_i & STREAMS) : '0;

  // a fence from the block wins over a software clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q       <= '0;
      table_fence_q <= 1'b0;
      mce_q         <= 1'b0;
      job_retry_q   <= '0;
      fence_evt_q   <= 1'b0;
    end else begin
      fence_q       <= (fence_q & ~sw_clr) | sw_set | block_set;
      table_fence_q <= table_hit | (table_fence_q & ~|sw_clr);
      mce_q         <= |block_set | (mce_q & ~mce_clr_i);
      // no job runs before mem_ready, so fences found by POST retry nothing
      job_retry_q   <= block_set & ~fence_q & {NS{mem_ready_i}};
      fence_evt_q   <= |block_set;
    end
  end

  // collars
  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      macro_fenced_o[m] = (m < NH) ? fence_q[m/2] : table_fence_q;
    end
  end

  assign fence_o     = fence_q;
  assign mce_o       = mce_q;
  assign job_retry_o = job_retry_q;
  assign fence_evt_o = fence_evt_q;

`ifndef SYNTHESIS
  a_streams_exist :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fence_o & ~STREAMS) == '0);
  a_table_fences_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_fence_q |-> fence_o == STREAMS);
  a_retry_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_retry_o & ~fence_o) == '0);
  a_retry_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_retry_o & $past(fence_o)) == '0);
  a_retry_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |job_retry_o |-> fence_evt_o);
  a_event_mce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_evt_o |-> mce_o);
`endif

endmodule
