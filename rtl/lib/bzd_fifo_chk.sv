// FIFO checker

module bzd_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] next_count;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // Occupancy limits
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // Skip the range check where the count width allows no larger value
  if ((1 << COUNT_W) - 1 > DEPTH) begin : gen_count_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  end

  // Flags follow the count
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != COUNT_W'(DEPTH)));
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  // Count moves by the handshakes
  assign next_count = count + COUNT_W'(push) - COUNT_W'(pop);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(next_count));

endmodule

bind bzd_fifo bzd_fifo_chk #(
    .DEPTH(DEPTH)
) u_bzd_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
);
