// Single-port RAM testbench

module tb_bzd_ram_sp;

  logic clk = 1'b0;
  logic [3:0] done;
  int errors[4];

  always #5 clk = ~clk;

  // Flops, one macro, three macro rows, two macro columns
  bzd_ram_sp_bench #(
      .WORDS(64),
      .WIDTH(32)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  bzd_ram_sp_bench #(
      .WORDS(256),
      .WIDTH(206)
  ) u_way (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  bzd_ram_sp_bench #(
      .WORDS(768),
      .WIDTH(20)
  ) u_deep (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  bzd_ram_sp_bench #(
      .WORDS(256),
      .WIDTH(300)
  ) u_wide (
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
