// Round-robin arbiter testbench

module tb_bzd_arb_rr;

  logic clk = 1'b0;
  logic [2:0] done;
  int errors[3];

  always #5 clk = ~clk;

  bzd_arb_rr_bench #(
      .N(4)
  ) u_four (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  bzd_arb_rr_bench #(
      .N(5)
  ) u_five (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  bzd_arb_rr_bench #(
      .N(64)
  ) u_trackers (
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
