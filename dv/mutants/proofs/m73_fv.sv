// Row m73 loads the collector's st_word_q in every S_WAIT cycle and on any read answer, where
// the design loads it only on a read answer in S_WAIT. The store answers a user exactly two cycles
// after its grant, the collector has one access in flight and waits for it in S_WAIT, and
// write_rsp_q masks the answer of a write, so read_rsp rises only in S_WAIT and S_WAIT ends only
// with it. The extra loads are therefore overwritten before st_word_q is read again.
//
// st_word_q has two readers: the compare of dec_write, which counts only while dec_q is high, and
// the write data of the store request, which the store uses only when the request writes. The
// shadow follows the row's rule with its own dec_write and is asserted equal to st_word_q at both.
//
// The environment is hub_fv on the repair side at the small configuration, with its checker off,
// and its assumptions are inherited: the TAP stays in reset (the proof script cuts the bridge's
// request free, so TAP-side accesses of any timing are covered), the APB requester holds a transfer
// until pready, an engine in reset never answers, an engine holds its fuse request until the
// acknowledge, and the fuse array acknowledges only a request. The RAM answers any word, which
// covers every stored value.
module m73_fv (
    input logic        clk_i,
    input logic        wait_state,
    input logic        idle_state,
    input logic        write_state,
    input logic        read_rsp,
    input logic [31:0] rsp_data,
    input logic        dec_q,
    input logic        dec_take,
    input logic        st_perr_q,
    input logic [31:0] repair_q,
    input logic [31:0] st_word_q,
    input logic        req_valid,
    input logic        req_write,
    input logic [31:0] req_wdata
);

  logic [31:0] shadow_q;
  logic        shadow_write;

  assign shadow_write = dec_take && !st_perr_q && repair_q != shadow_q;

  // the row's load rule
  always_ff @(posedge clk_i) begin
    if (wait_state || read_rsp) shadow_q <= rsp_data;
    else if (idle_state && shadow_write) shadow_q <= repair_q;
  end

  always_comb begin
    // readers of st_word_q
    if (dec_q) assert (shadow_q == st_word_q);
    if (req_valid && req_write) assert (shadow_q == req_wdata);

    // lemmas
    if (read_rsp) assert (wait_state);
    if (write_state) assert (shadow_q == st_word_q);
  end

endmodule

bind cmb_hub_collect m73_fv u_m73 (
    .clk_i      (clk_i),
    .wait_state (st_q == S_WAIT),
    .idle_state (st_q == S_IDLE),
    .write_state(st_q == S_WRITE),
    .read_rsp   (read_rsp),
    .rsp_data   (store_rsp_i.rdata),
    .dec_q      (dec_q),
    .dec_take   (dec_take),
    .st_perr_q  (st_perr_q),
    .repair_q   (repair_q),
    .st_word_q  (st_word_q),
    .req_valid  (store_req_o.valid),
    .req_write  (store_req_o.write),
    .req_wdata  (store_req_o.wdata)
);
