// SECDED testbench

module tb_bzd_secded;

  logic [3:0] done;
  int errors[4];

  // Key word, body word, a 64-bit word and the smallest size
  bzd_secded_bench #(
      .DATA_W(27),
      .CODE_W(34)
  ) u_key (
      .done  (done[0]),
      .errors(errors[0])
  );

  bzd_secded_bench #(
      .DATA_W(129),
      .CODE_W(138)
  ) u_body (
      .done  (done[1]),
      .errors(errors[1])
  );

  bzd_secded_bench #(
      .DATA_W(64),
      .CODE_W(72)
  ) u_word (
      .done  (done[2]),
      .errors(errors[2])
  );

  bzd_secded_bench #(
      .DATA_W(4),
      .CODE_W(8)
  ) u_small (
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
