module cmb_march_seq
  import cmb_pkg::*;
(
    input  logic                  clk_i,
    // disable iff in the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cmb_elem_t [     15:0] prog_i,
    input  logic                  start_i,
    input  logic                  empty_i,
    input  logic                  phys_i,
    input  logic      [ROW_W-1:0] lo_i,
    input  logic      [ROW_W-1:0] hi_i,
    input  logic                  halt_i,
    output logic                  active_o,
    output cmb_op_t               op_o
);

  logic                   active_q;
  logic      [ELEM_W-1:0] elem_q;
  cmb_elem_t              elem_cur_q;
  cmb_elem_t              elem_next_q;
  logic      [ ROW_W-1:0] row_q;
  logic      [ OPI_W-1:0] opi_q;
  logic      [ ROW_W-1:0] lo_q;
  logic      [ ROW_W-1:0] hi_q;
  logic                   phys_q;

  logic                   last_op;
  logic                   last_row;
  logic                   last_elem;

  assign last_op   = opi_q == elem_cur_q.nops_m1;
  assign last_row  = row_q == (elem_cur_q.down ? lo_q : hi_q);
  assign last_elem = elem_cur_q.last || elem_q == ELEM_W'(15);

  // element, row and op counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      elem_q      <= '0;
      elem_cur_q  <= '0;
      elem_next_q <= '0;
      row_q       <= '0;
      opi_q       <= '0;
      lo_q        <= '0;
      hi_q        <= '0;
      phys_q      <= 1'b0;
    end else if (start_i) begin
      active_q    <= !empty_i && !halt_i;
      elem_q      <= '0;
      elem_cur_q  <= prog_i[0];
      elem_next_q <= prog_i[1];
      row_q       <= prog_i[0].down ? hi_i : lo_i;
      opi_q       <= '0;
      lo_q        <= lo_i;
      hi_q        <= hi_i;
      phys_q      <= phys_i;
    end else if (active_q) begin
      if (halt_i || (last_op && last_row && last_elem)) begin
        active_q <= 1'b0;
      end

      if (!last_op) begin
        opi_q <= opi_q + OPI_W'(1);
      end else begin
        opi_q <= '0;
        if (!last_row) begin
          row_q <= elem_cur_q.down ? row_q - ROW_W'(1) : row_q + ROW_W'(1);
        end else begin
          elem_q      <= elem_q + ELEM_W'(1);
          elem_cur_q  <= elem_next_q;
          elem_next_q <= prog_i[elem_q+ELEM_W'(2)];
          row_q       <= elem_next_q.down ? hi_q : lo_q;
        end
      end
    end
  end

  assign active_o = active_q;

  always_comb begin
    op_o       = '0;
    op_o.valid = active_q;
    op_o.write = elem_cur_q.op_write[opi_q];
    op_o.pol   = elem_cur_q.op_pol[opi_q];
    op_o.bg    = elem_cur_q.bg;
    op_o.phys  = phys_q;
    op_o.addr  = row_q;
    op_o.elem  = elem_q;
    op_o.opi   = opi_q;
  end

`ifndef SYNTHESIS
  a_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !halt_i && !(last_op && last_row && last_elem) |=> active_q)
  else $error("gap in the op stream");

  a_op_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && !last_op |=> opi_q == $past(
      opi_q
  ) + OPI_W'(1) && row_q == $past(
      row_q
  ) && elem_q == $past(
      elem_q
  ))
  else $error("op index did not step");

  a_row_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && last_op && !last_row |=> opi_q == '0 && elem_q == $past(
      elem_q
  ) && row_q == ($past(
      elem_cur_q.down
  ) ? $past(
      row_q
  ) - ROW_W'(1) : $past(
      row_q
  ) + ROW_W'(1)))
  else $error("row did not step");

  a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> row_q >= lo_q && row_q <= hi_q)
  else $error("row outside the run range");
`endif

endmodule
