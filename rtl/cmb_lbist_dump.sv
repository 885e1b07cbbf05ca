module cmb_lbist_dump
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NC = CFG.num_chains,
    localparam int unsigned FREE_W = $clog2(CFG.fifo_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // masked slices of the dump unload
    input logic             push_i,
    input logic [LEN_W-1:0] push_index_i,
    input logic [   NC-1:0] push_slice_i,

    // register file
    input  logic                 pop_i,
    output cmb_lbist_dump_head_t head_o,

    // run control and sequencer
    input  logic              flush_i,  // wins over a push or pop of the same cycle
    output logic              empty_o,  // low while a slice is written
    output logic [FREE_W-1:0] free_o
);

  localparam int unsigned DEPTH = CFG.fifo_depth;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  if (DEPTH < 2 || DEPTH > 7) begin : g_depth_check
    $error("cmb_lbist_dump: fifo_depth must be 2 to 7");
  end

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return ptr == ptr_t'(DEPTH - 1) ? '0 : ptr + ptr_t'(1);
  endfunction

  logic [DEPTH-1:0][LEN_W-1:0] index_q;
  logic [DEPTH-1:0][NC-1:0] slice_q;
  ptr_t write_q;
  ptr_t read_q;
  logic [FREE_W-1:0] count_q;

  logic do_push;
  logic do_pop;

  assign do_pop  = pop_i && count_q != '0;
  assign do_push = push_i && (count_q != FREE_W'(DEPTH) || do_pop);

  // storage
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      index_q[write_q] <= push_index_i;
      slice_q[write_q] <= push_slice_i;
    end
  end

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) write_q <= next_ptr(write_q);
      if (do_pop) read_q <= next_ptr(read_q);
      if (do_push && !do_pop) count_q <= count_q + FREE_W'(1);
      else if (do_pop && !do_push) count_q <= count_q - FREE_W'(1);
    end
  end

  // head, zero when empty
  logic head_valid;

  assign head_valid = count_q != '0;

  always_comb begin
    head_o = '0;
    head_o.valid = head_valid;
    head_o.count = 3'(count_q);
    if (head_valid) begin
      head_o.index = index_q[read_q];
      head_o.slice = MAX_NC'(slice_q[read_q]);
    end
  end

  assign empty_o = !head_valid && !push_i;
  assign free_o  = FREE_W'(DEPTH) - count_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_no_overflow :
  assert property (push_i && !flush_i |-> count_q != FREE_W'(DEPTH))
  else $error("dump fifo overflow");

  a_no_pop_empty :
  assert property (pop_i && !flush_i |-> count_q != '0)
  else $error("dump fifo popped while empty");
`endif

endmodule
