module tb_collar;

  localparam int unsigned BENCHES = 5;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the reduced collar of the proofs, the three macro sizes and a narrow one-port
  tb_collar_bench #(
      .ONE_PORT(1'b0),
      .DEPTH   (8),
      .WIDTH   (4)
  ) u_2p_8x4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_collar_bench #(
      .ONE_PORT     (1'b0),
      .DEPTH        (2048),
      .WIDTH        (72),
      .RANDOM_CYCLES(2000)
  ) u_2p_2048x72 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_collar_bench #(
      .ONE_PORT     (1'b1),
      .DEPTH        (1024),
      .WIDTH        (64),
      .RANDOM_CYCLES(2000)
  ) u_1p_1024x64 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_collar_bench #(
      .ONE_PORT     (1'b1),
      .DEPTH        (512),
      .WIDTH        (36),
      .RANDOM_CYCLES(2000)
  ) u_1p_512x36 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_collar_bench #(
      .ONE_PORT(1'b1),
      .DEPTH   (8),
      .WIDTH   (5)
  ) u_1p_8x5 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "tb_collar: %0d errors", total);
    end
    $display("tb_collar: all checks passed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_collar: timeout");
  end

endmodule
