// Round-robin arbiter

module bzd_arb_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] gnt
);

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // Pick the lowest request at or above the pointer, else the lowest overall
  assign masked_req = req & priority_mask;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt = req & (~req + 1'b1);
  assign gnt = (masked_req != '0) ? masked_gnt : plain_gnt;

  // Move the pointer past the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && gnt != '0) begin
      priority_mask <= ~(gnt - 1'b1) & ~gnt;
    end
  end

endmodule
