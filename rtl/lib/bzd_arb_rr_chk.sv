// Round-robin arbiter checker

module bzd_arb_rr_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] gnt
);

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);
  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (gnt != '0));

endmodule

bind bzd_arb_rr bzd_arb_rr_chk #(
    .N(N)
) u_bzd_arb_rr_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .gnt  (gnt)
);
