module cmb_ecc_gen #(
    parameter int unsigned NM = 24
) (
    input  logic          clk_i,
    output logic [NM-1:0] ce_o,
    output logic [NM-1:0] ue_o
);

  int unsigned left[NM];
  int unsigned gap[NM];
  int unsigned wait_cycles[NM];
  logic [NM-1:0] ue_due;

  initial begin
    ce_o = '0;
    ue_o = '0;
    ue_due = '0;
    for (int m = 0; m < int'(NM); m++) begin
      left[m] = 0;
      gap[m] = 0;
      wait_cycles[m] = 0;
    end
  end

  // count correctable events on a macro, one every gap + 1 cycles
  function automatic void correctable(int unsigned m, int unsigned count, int unsigned spacing);
    left[m] = count;
    gap[m] = spacing;
    wait_cycles[m] = 0;
  endfunction

  function automatic void uncorrectable(int unsigned m);
    ue_due[m] = 1'b1;
  endfunction

  function automatic bit busy();
    for (int m = 0; m < int'(NM); m++) if (left[m] != 0) return 1'b1;
    return ue_due != '0;
  endfunction

  always @(posedge clk_i) begin
    for (int m = 0; m < int'(NM); m++) begin
      ce_o[m] <= 1'b0;
      if (left[m] != 0) begin
        if (wait_cycles[m] == 0) begin
          ce_o[m] <= 1'b1;
          left[m] = left[m] - 1;
          wait_cycles[m] = gap[m];
        end else begin
          wait_cycles[m] = wait_cycles[m] - 1;
        end
      end
    end
    ue_o <= ue_due;
    ue_due = '0;
  end

endmodule
