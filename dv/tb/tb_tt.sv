module tb;

  localparam int unsigned BENCHES = 3;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the proof size and the history macro
  tb_tt_bench #(
      .DEPTH        (8),
      .WIDTH        (4),
      .NAME         ("8x4"),
      .RANDOM_CYCLES(20000),
      .DEFECT_LO    (0),
      .DEFECT_HI    (7)
  ) u_8x4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_tt_bench #(
      .DEPTH        (2048),
      .WIDTH        (72),
      .NAME         ("2048x72"),
      .RANDOM_CYCLES(8000),
      .DEFECT_LO    (1016),
      .DEFECT_HI    (1047)
  ) u_2048x72 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // the sweep over four collars
  tb_tt_sweep u_sweep (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "tb_tt: %0d errors", total);
    end
    $display("tb_tt: all checks passed");
    $finish;
  end

  initial begin
    #4us;
    $fatal(1, "tb_tt: timeout");
  end

endmodule
