// Round-robin arbiter bench for one size

module bzd_arb_rr_bench #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic         rst_n;
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] gnt;
  int           last;
  int           grants  [N];

  bzd_arb_rr #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .gnt    (gnt)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("arb_rr %0d: %s", N, what);
    end
  endtask

  // Search from the one after the last winner
  function automatic logic [N-1:0] expected_grant();
    for (int offset = 1; offset <= int'(N); offset++) begin
      int index = (last + offset) % N;
      if (req[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  task automatic step(input int request_percent);
    logic [N-1:0] expected;
    @(negedge clk);
    for (int index = 0; index < int'(N); index++)
      req[index] = ($urandom_range(99) < request_percent);
    advance = ($urandom_range(99) < 75);
    #1;
    expected = expected_grant();
    check(gnt == expected, $sformatf("req %b: grant %b, expected %b", req, gnt, expected));
    if (advance && expected != '0) begin
      last = $clog2(expected);
      grants[last]++;
    end
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    foreach (grants[index]) grants[index] = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    last  = N - 1;

    // Sparse, busy and saturated requests, with a reset in the middle
    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      step((cycle % 1000 < 300) ? 20 : (cycle % 1000 < 700) ? 60 : 100);
      if (cycle == CYCLES / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        req   = '0;
        @(negedge clk);
        rst_n = 1'b1;
        last  = N - 1;
      end
    end

    foreach (grants[index]) check(grants[index] > 0, $sformatf("requester %0d never won", index));
    $display("arb_rr %0d: %0d errors", N, errors);
    done = 1'b1;
  end

endmodule
