// Two-port RAM testbench

module tb_bzd_ram_1r1w;

  logic clk = 1'b0;
  logic [3:0] done;
  int errors[4];

  always #5 clk = ~clk;

  // Flops, packed pseudo-LRU words, two macro rows and columns, one macro
  bzd_ram_1r1w_bench #(
      .WORDS(64),
      .WIDTH(32)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  bzd_ram_1r1w_bench #(
      .WORDS(1024),
      .WIDTH(15)
  ) u_plru (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  bzd_ram_1r1w_bench #(
      .WORDS(256),
      .WIDTH(100)
  ) u_wide (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  bzd_ram_1r1w_bench #(
      .WORDS(128),
      .WIDTH(64)
  ) u_macro (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    wait (&done);
    if (errors.sum() == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors.sum());
    $finish;
  end

endmodule
