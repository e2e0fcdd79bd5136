// FIFO testbench

module tb_bzd_fifo;

  logic clk = 1'b0;
  logic [2:0] done;
  int errors[3];

  always #5 clk = ~clk;

  bzd_fifo_bench #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  bzd_fifo_bench #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_depth5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  bzd_fifo_bench #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    wait (&done);
    if (errors.sum() == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors.sum());
    $finish;
  end

endmodule
